// Loop state from tq_cap_loop for statistics and status.
interface tq_loop_if;
  import tq_pkg::*;

  logic [FRAC_W-1:0] frac;  // applied fraction after the minimum and the ramp
  logic              safe;  // no usable power source, safe level applied
  logic              update;  // the controller stepped this cycle

  modport loop(output frac, output safe, output update);
  modport unit(input frac, input safe, input update);
endinterface
