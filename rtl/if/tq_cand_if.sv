// Decoded candidates of both subchannels in stage C1, from tq_cmd_tap.
interface tq_cand_if;
  import tq_pkg::*;

  cand_t [NUM_SUBCH-1:0][NUM_CAND-1:0] cand;
  logic  [  STAMP_W-1:0]               now;  // DRAM-clock time of slot 0 of the offer the gate decides

  modport tap(output cand, output now);
  modport unit(input cand, input now);
endinterface
