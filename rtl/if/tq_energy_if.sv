// Estimated power per period from tq_energy_est.
interface tq_energy_if;
  import tq_pkg::*;

  logic            est_valid;  // a period completed and est_mw holds its power
  logic [MW_W-1:0] est_mw;
  logic [MW_W-1:0] est_cmd_mw;  // command part of the same period, two cycles after est_mw

  modport energy(output est_valid, output est_mw, output est_cmd_mw);
  modport unit(input est_valid, input est_mw, input est_cmd_mw);
endinterface
