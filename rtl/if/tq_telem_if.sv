// Validated and smoothed telemetry, and the selected power source, from tq_telem.
interface tq_telem_if;
  import tq_pkg::*;

  logic                                  pwr_valid;  // new smoothed power value
  logic     [      MW_W-1:0]             pwr_mw;
  logic     [      MW_W-1:0]             pwr_raw;  // last accepted unfiltered sample, held
  pwr_src_e                              pwr_src;
  logic                                  src_switch;  // source changed this cycle
  logic     [ NUM_DIMMS-1:0]             temp_valid;  // new smoothed temperature
  logic     [ NUM_DIMMS-1:0][TEMP_W-1:0] temp;
  logic     [ NUM_DIMMS-1:0][TEMP_W-1:0] temp_raw;  // last validated unfiltered sample
  logic     [ NUM_DIMMS-1:0]             temp_lost;  // stale, in a bad run, or never seen
  logic     [NUM_REJECT-1:0]             pt_reject;  // one pulse per rejection or clamp
  logic     [NUM_REJECT-1:0]             tt_reject;
  logic                                  fallback;  // switch away from telemetry

  modport telem(
      output pwr_valid,
      output pwr_mw,
      output pwr_raw,
      output pwr_src,
      output src_switch,
      output temp_valid,
      output temp,
      output temp_raw,
      output temp_lost,
      output pt_reject,
      output tt_reject,
      output fallback
  );
  modport unit(
      input pwr_valid,
      input pwr_mw,
      input pwr_raw,
      input pwr_src,
      input src_switch,
      input temp_valid,
      input temp,
      input temp_raw,
      input temp_lost,
      input pt_reject,
      input tt_reject,
      input fallback
  );
endinterface
