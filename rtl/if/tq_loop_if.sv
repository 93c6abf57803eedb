// Loop state from tq_cap_loop for statistics and status.
interface tq_loop_if;
  import tq_pkg::*;

  logic [MW_W-1:0] budget;  // applied command-power budget, LOOP_BUDGET
  logic            in_force;  // the energy credit applies
  logic            safe;  // no usable power source, safe level applied
  logic            update;  // the controller stepped this cycle

  modport loop(output budget, output in_force, output safe, output update);
  modport unit(input budget, input in_force, input safe, input update);
endinterface
