// Telemetry validation, power source selection and smoothing.
module tq_telem
  import tq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tq_cfg_if.unit cfg_if,
    tq_energy_if.unit energy_if,
    input logic pwr_valid,
    input logic [MW_W-1:0] pwr_sample,
    input logic [15:0] pwr_status,
    input logic temp_valid,
    input logic temp_dimm,
    input logic [TEMP_W-1:0] temp_sample,
    input logic [15:0] temp_status,
    tq_telem_if.telem telem_if
);

  // INPUT REGISTERS
  logic              pwr_valid_q;
  logic [  MW_W-1:0] pwr_sample_q;
  logic [      15:0] pwr_status_q;
  logic              temp_valid_q;
  logic              temp_dimm_q;
  logic [TEMP_W-1:0] temp_sample_q;
  logic [      15:0] temp_status_q;
  logic              est_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pwr_valid_q  <= 1'b0;
      temp_valid_q <= 1'b0;
      est_valid_q  <= 1'b0;
    end else begin
      pwr_valid_q  <= pwr_valid;
      temp_valid_q <= temp_valid;
      est_valid_q  <= energy_if.est_valid;
    end
  end

  always_ff @(posedge clk) begin
    pwr_sample_q  <= pwr_sample;
    pwr_status_q  <= pwr_status;
    temp_dimm_q   <= temp_dimm;
    temp_sample_q <= temp_sample;
    temp_status_q <= temp_status;
  end

  // POWER CHECK
  logic            pwr_used;
  logic            pwr_restart;
  logic [MW_W-1:0] pwr_used_value;
  logic            pwr_healthy;
  logic            pwr_healthy_next;

  tq_telem_check #(
      .DATA_W(MW_W),
      .SIGNED(1'b0)
  ) u_pwr_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .status_mask (cfg_if.cfg.pt_status_mask),
      .min_value   (cfg_if.cfg.pt_min),
      .max_value   (cfg_if.cfg.pt_max),
      .slew        (cfg_if.cfg.pt_slew),
      .stale       (cfg_if.cfg.pt_stale),
      .stuck       (cfg_if.cfg.pt_stuck),
      .bad_run     (cfg_if.cfg.pt_bad_run),
      .good_run    (cfg_if.cfg.pt_good_run),
      .sample_valid(pwr_valid_q),
      .sample      (pwr_sample_q),
      .status      (pwr_status_q),
      .used        (pwr_used),
      .restart     (pwr_restart),
      .used_value  (pwr_used_value),
      .reject      (telem_if.pt_reject),
      .healthy     (pwr_healthy),
      .healthy_next(pwr_healthy_next)
  );

  // TEMPERATURE CHECKS
  logic [NUM_DIMMS-1:0]                 temp_used;
  logic [NUM_DIMMS-1:0]                 temp_restart;
  logic [NUM_DIMMS-1:0][    TEMP_W-1:0] temp_used_value;
  logic [NUM_DIMMS-1:0][NUM_REJECT-1:0] temp_reject;
  logic [NUM_DIMMS-1:0]                 temp_healthy;
  logic [NUM_DIMMS-1:0]                 temp_healthy_next;

  for (genvar d = 0; d < NUM_DIMMS; d++) begin : g_dimm
    tq_telem_check #(
        .DATA_W(TEMP_W),
        .SIGNED(1'b1)
    ) u_temp_check (
        .clk         (clk),
        .rst_n       (rst_n),
        .status_mask (cfg_if.cfg.tt_status_mask),
        .min_value   (cfg_if.cfg.tt_min),
        .max_value   (cfg_if.cfg.tt_max),
        .slew        (cfg_if.cfg.tt_slew),
        .stale       (cfg_if.cfg.tt_stale),
        .stuck       (cfg_if.cfg.tt_stuck),
        .bad_run     (cfg_if.cfg.tt_bad_run),
        .good_run    (cfg_if.cfg.tt_good_run),
        .sample_valid(temp_valid_q && (temp_dimm_q == 1'(d))),
        .sample      (temp_sample_q),
        .status      (temp_status_q),
        .used        (temp_used[d]),
        .restart     (temp_restart[d]),
        .used_value  (temp_used_value[d]),
        .reject      (temp_reject[d]),
        .healthy     (temp_healthy[d]),
        .healthy_next(temp_healthy_next[d])
    );
  end

  // Two stale expiries in one cycle can only follow a commit that lowers STALE, and count once.
  always_comb begin
    telem_if.tt_reject = '0;
    for (int unsigned d = 0; d < NUM_DIMMS; d++) telem_if.tt_reject |= temp_reject[d];
  end

  assign telem_if.pwr_raw   = pwr_used_value;
  assign telem_if.temp_raw  = temp_used_value;
  assign telem_if.temp_lost = ~temp_healthy;

  // POWER SOURCE
  logic     est_seen_q;
  logic     est_seen_next;
  pwr_src_e src_q;
  pwr_src_e src_next;
  logic     src_switch_q;
  logic     fallback_q;

  assign est_seen_next = est_seen_q || est_valid_q;

  always_comb begin
    if (pwr_healthy_next) src_next = SRC_TELEM;
    else if (est_seen_next) src_next = SRC_EST;
    else src_next = SRC_NONE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      est_seen_q   <= 1'b0;
      src_q        <= SRC_NONE;
      src_switch_q <= 1'b0;
      fallback_q   <= 1'b0;
    end else begin
      est_seen_q   <= est_seen_next;
      src_q        <= src_next;
      src_switch_q <= src_next != src_q;
      fallback_q   <= (src_q == SRC_TELEM) && (src_next != SRC_TELEM);
    end
  end

  assign telem_if.pwr_src    = src_q;
  assign telem_if.src_switch = src_switch_q;
  assign telem_if.fallback   = fallback_q;

  // SMOOTHING
  // A used sample that finds its reference invalid (after reset, a stale expiry or a bad run)
  // restarts its filter, so a stream that comes back is not averaged with its old values.
  tq_fir_filter #(
      .NUM_STREAMS(1),
      .DATA_W     (MW_W),
      .SIGNED     (1'b0)
  ) u_pwr_filter (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pwr_used),
      .in_seed  (pwr_restart),
      .in_stream(1'b0),
      .in_value (pwr_used_value),
      .out_valid(telem_if.pwr_valid),
      .out_value(telem_if.pwr_mw)
  );

  // One temperature sample is checked per cycle, so at most one DIMM has a used sample.
  logic              temp_filter_dimm;
  logic [TEMP_W-1:0] temp_filter_value;

  assign temp_filter_dimm  = temp_used[1];
  assign temp_filter_value = temp_used_value[temp_filter_dimm];

  tq_fir_filter #(
      .NUM_STREAMS(NUM_DIMMS),
      .DATA_W     (TEMP_W),
      .SIGNED     (1'b1)
  ) u_temp_filter (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (|temp_used),
      .in_seed  (temp_restart[temp_filter_dimm]),
      .in_stream(temp_filter_dimm),
      .in_value (temp_filter_value),
      .out_valid(telem_if.temp_valid),
      .out_value(telem_if.temp)
  );

  // The estimate's value is read by the loop, not here
  logic unused_signals;
  assign unused_signals = ^{energy_if.est_mw, pwr_healthy, temp_healthy_next};

endmodule
