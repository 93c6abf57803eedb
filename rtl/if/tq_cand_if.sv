// Decoded candidates of both subchannels in stage C1, from tq_cmd_tap.
interface tq_cand_if;
  import tq_pkg::*;

  cand_t [NUM_SUBCH-1:0][NUM_CAND-1:0] cand;
  logic  [  STAMP_W-1:0]               now;  // DRAM-clock time of slot 0 of the offer the gate decides

  // Activates of the offer in C1, the one the gate decides next, clipped to NUM_PASS
  logic [NUM_SUBCH-1:0][ALLOW_W-1:0] demand_act;
  logic [NUM_SUBCH-1:0][NUM_TENANTS-1:0][ALLOW_W-1:0] demand_tenant;

  modport tap(output cand, output now, output demand_act, output demand_tenant);
  modport unit(input cand, input now, input demand_act, input demand_tenant);
  // The decision partition's copy for the statistics: the candidates and the time, no demand
  modport fwd(output cand, output now);
  modport stats(input cand, input now);
endinterface
