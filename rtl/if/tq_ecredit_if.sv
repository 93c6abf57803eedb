// Channel energy credit: refill from tq_cap_loop, permit and withhold counts from tq_decide.
interface tq_ecredit_if;
  import tq_pkg::*;

  // FROM THE LOOP
  logic                        in_force;  // the credit permit applies; 0 holds the credit at zero
  logic        [EREFILL_W-1:0] refill;  // applied refill per cycle, 1/16 pJ

  // FROM THE CREDIT
  logic                        permit;  // activates, reads and writes may pass on the credit
  logic signed [ECREDIT_W-1:0] level;  // credit after the last update, 1/16 pJ
  logic        [  EHELD_W-1:0] credit_held;  // throttle leave-outs that only the credit refused

  modport loop(output in_force, output refill, input credit_held);
  modport credit(
      input in_force,
      input refill,
      output permit,
      output level,
      output credit_held
  );
  modport gate(input permit);
  modport unit(input in_force, input refill, input level);
endinterface
