// Bound checks of tq_telem: reject pulses, source transitions, loss flags and the filter graphs.
module tq_telem_chk
  import tq_pkg::*;
  import tq_fir_coef_pkg::*;
#(
    parameter int unsigned PWR_X_W = MW_W + 1,
    parameter int unsigned TEMP_X_W = TEMP_W + 1,
    parameter int unsigned PWR_PROD_W = PWR_X_W + FIR_FRAC_W + 1,
    parameter int unsigned TEMP_PROD_W = TEMP_X_W + FIR_FRAC_W + 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      pwr_checked,   // a power sample is checked this cycle
    input logic                      temp_checked,
    input logic                      temp_dimm,
    input logic                      pwr_used,      // result of last cycle's check
    input logic     [ NUM_DIMMS-1:0] temp_used,
    input logic                      pwr_valid,
    input logic     [ NUM_DIMMS-1:0] temp_valid,
    input pwr_src_e                  pwr_src,
    input logic                      src_switch,
    input logic                      fallback,
    input logic     [ NUM_DIMMS-1:0] temp_lost,
    input logic     [NUM_REJECT-1:0] pt_reject,
    input logic     [NUM_REJECT-1:0] tt_reject,

    // Graph inputs at depth 1 and products at depth 2
    input logic                                     pwr_graph_valid,
    input logic [  PWR_PROD_W-1:0]                  pwr_graph_x,
    input logic [FIR_DISTINCT-1:0][ PWR_PROD_W-1:0] pwr_product,
    input logic                                     temp_graph_valid,
    input logic [ TEMP_PROD_W-1:0]                  temp_graph_x,
    input logic [FIR_DISTINCT-1:0][TEMP_PROD_W-1:0] temp_product
);

  localparam int unsigned FILTER_DELAY = 4;  // used sample to smoothed output
  localparam logic [NUM_REJECT-1:0] DROP_MASK = (NUM_REJECT'(1) << REJ_STATUS) |
      (NUM_REJECT'(1) << REJ_RANGE) | (NUM_REJECT'(1) << REJ_STUCK);
  localparam logic [NUM_REJECT-1:0] SAMPLE_MASK = DROP_MASK | (NUM_REJECT'(1) << REJ_SLEW);

  // Failures are counted for testbenches that run on past the first one
  int unsigned failures = 0;

  // HISTORY
  logic pwr_checked_q;
  logic temp_checked_q;
  logic temp_dimm_q;
  pwr_src_e src_q;
  logic [NUM_DIMMS-1:0] lost_q;
  logic est_shown_q;  // pwr_src has been SRC_EST since reset
  logic [FILTER_DELAY-1:0] pwr_used_q;
  logic [FILTER_DELAY-1:0][NUM_DIMMS-1:0] temp_used_q;
  logic pwr_graph_valid_q;
  logic [PWR_PROD_W-1:0] pwr_graph_x_q;
  logic temp_graph_valid_q;
  logic [TEMP_PROD_W-1:0] temp_graph_x_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pwr_checked_q      <= 1'b0;
      temp_checked_q     <= 1'b0;
      src_q              <= SRC_NONE;
      lost_q             <= '1;
      est_shown_q        <= 1'b0;
      pwr_used_q         <= '0;
      temp_used_q        <= '0;
      pwr_graph_valid_q  <= 1'b0;
      temp_graph_valid_q <= 1'b0;
    end else begin
      pwr_checked_q      <= pwr_checked;
      temp_checked_q     <= temp_checked;
      src_q              <= pwr_src;
      lost_q             <= temp_lost;
      est_shown_q        <= est_shown_q || (pwr_src == SRC_EST);
      pwr_used_q         <= {pwr_used_q[FILTER_DELAY-2:0], pwr_used};
      temp_used_q        <= {temp_used_q[FILTER_DELAY-2:0], temp_used};
      pwr_graph_valid_q  <= pwr_graph_valid;
      temp_graph_valid_q <= temp_graph_valid;
    end
  end

  always_ff @(posedge clk) begin
    temp_dimm_q    <= temp_dimm;
    pwr_graph_x_q  <= pwr_graph_x;
    temp_graph_x_q <= temp_graph_x;
  end

  // DERIVED CONDITIONS
  logic                 pt_one_pulse;
  logic                 tt_one_sample_pulse;
  logic                 pt_sample_pulse;
  logic                 tt_sample_pulse;
  logic                 pt_fate;
  logic                 tt_fate;
  logic                 pwr_stale_alone;
  logic                 src_legal;
  logic                 switch_exact;
  logic                 fallback_exact;
  logic                 telem_entry_ok;
  logic                 telem_exit_ok;
  logic                 none_ok;
  logic [NUM_DIMMS-1:0] lost_rise_ok;
  logic [NUM_DIMMS-1:0] lost_fall_ok;
  logic                 temp_used_ok;
  logic                 pwr_output_ok;
  logic                 temp_output_ok;
  logic                 pwr_graph_ok;
  logic                 temp_graph_ok;

  always_comb begin
    pt_one_pulse = $onehot0(pt_reject);
    tt_one_sample_pulse = $onehot0(tt_reject & SAMPLE_MASK);
    pt_sample_pulse = |(pt_reject & SAMPLE_MASK);
    tt_sample_pulse = |(tt_reject & SAMPLE_MASK);

    // Every checked sample is used or dropped, never both, and nothing else gives a sample pulse
    pt_fate = pwr_checked_q ? (pwr_used != |(pt_reject & DROP_MASK)) && !pt_reject[REJ_STALE]
                            : !pwr_used && !pt_sample_pulse;
    tt_fate = temp_checked_q ? (|temp_used != |(tt_reject & DROP_MASK))
                             : !(|temp_used) && !tt_sample_pulse;
    temp_used_ok = $onehot0(temp_used) && (!(|temp_used) || temp_used[temp_dimm_q]);
    pwr_stale_alone = !pt_reject[REJ_STALE] || !pwr_checked_q;

    src_legal = pwr_src inside {SRC_TELEM, SRC_EST, SRC_NONE};
    switch_exact = src_switch == (pwr_src != src_q);
    fallback_exact = fallback == ((src_q == SRC_TELEM) && (pwr_src != SRC_TELEM));

    // Telemetry is taken up only on a used sample and dropped only on a drop or a stale expiry
    telem_entry_ok = (pwr_src != SRC_TELEM) || (src_q == SRC_TELEM) || pwr_used;
    telem_exit_ok = (src_q != SRC_TELEM) || (pwr_src == SRC_TELEM) ||
        |(pt_reject & (DROP_MASK | (NUM_REJECT'(1) << REJ_STALE)));

    // A usable estimate stays usable until reset
    none_ok = (pwr_src != SRC_NONE) || !est_shown_q;

    for (int unsigned d = 0; d < NUM_DIMMS; d++) begin
      lost_rise_ok[d] = !temp_lost[d] || lost_q[d] ||
          tt_reject[REJ_STALE] || (temp_checked_q && temp_dimm_q == 1'(d) &&
          |(tt_reject & DROP_MASK));
      lost_fall_ok[d] = temp_lost[d] || !lost_q[d] || temp_used[d];
    end

    pwr_output_ok  = pwr_valid == pwr_used_q[FILTER_DELAY-1];
    temp_output_ok = temp_valid == temp_used_q[FILTER_DELAY-1];

    pwr_graph_ok   = 1'b1;
    temp_graph_ok  = 1'b1;
    for (int unsigned k = 0; k < FIR_DISTINCT; k++) begin
      if (pwr_graph_valid_q && ($signed(
              pwr_product[k]
          ) != $signed(
              pwr_graph_x_q
          ) * $signed(
              PWR_PROD_W'(FIR_COEF[k])
          )))
        pwr_graph_ok = 1'b0;
      if (temp_graph_valid_q && ($signed(
              temp_product[k]
          ) != $signed(
              temp_graph_x_q
          ) * $signed(
              TEMP_PROD_W'(FIR_COEF[k])
          )))
        temp_graph_ok = 1'b0;
    end
  end

  // ASSERTIONS
  a_pt_one_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pt_one_pulse)
  else begin
    failures++;
    $error("pt_reject %b has more than one reason", pt_reject);
  end

  a_tt_one_sample_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tt_one_sample_pulse)
  else begin
    failures++;
    $error("tt_reject %b has more than one sample reason", tt_reject);
  end

  a_pt_fate :
  assert property (@(posedge clk) disable iff (!rst_n) pt_fate && pwr_stale_alone)
  else begin
    failures++;
    $error("power sample fate: checked %b used %b reject %b", pwr_checked_q, pwr_used, pt_reject);
  end

  a_tt_fate :
  assert property (@(posedge clk) disable iff (!rst_n) tt_fate && temp_used_ok)
  else begin
    failures++;
    $error("temperature sample fate: checked %b dimm %0d used %b reject %b", temp_checked_q,
           temp_dimm_q, temp_used, tt_reject);
  end

  a_src_legal :
  assert property (@(posedge clk) disable iff (!rst_n) src_legal)
  else begin
    failures++;
    $error("pwr_src has the reserved value %0d", pwr_src);
  end

  a_switch_exact :
  assert property (@(posedge clk) disable iff (!rst_n) switch_exact)
  else begin
    failures++;
    $error("src_switch %b with pwr_src %0d after %0d", src_switch, pwr_src, src_q);
  end

  a_fallback_exact :
  assert property (@(posedge clk) disable iff (!rst_n) fallback_exact)
  else begin
    failures++;
    $error("fallback %b with pwr_src %0d after %0d", fallback, pwr_src, src_q);
  end

  a_fallback_switch :
  assert property (@(posedge clk) disable iff (!rst_n) !fallback || src_switch)
  else begin
    failures++;
    $error("fallback without src_switch");
  end

  a_telem_entry :
  assert property (@(posedge clk) disable iff (!rst_n) telem_entry_ok)
  else begin
    failures++;
    $error("pwr_src became SRC_TELEM without a used power sample");
  end

  a_telem_exit :
  assert property (@(posedge clk) disable iff (!rst_n) telem_exit_ok)
  else begin
    failures++;
    $error("pwr_src left SRC_TELEM without a rejection or a stale expiry");
  end

  a_estimate_kept :
  assert property (@(posedge clk) disable iff (!rst_n) none_ok)
  else begin
    failures++;
    $error("pwr_src returned to SRC_NONE after the estimate was in use");
  end

  for (genvar d = 0; d < NUM_DIMMS; d++) begin : g_dimm
    a_lost_rise :
    assert property (@(posedge clk) disable iff (!rst_n) lost_rise_ok[d])
    else begin
      failures++;
      $error("temp_lost[%0d] set without a rejection or a stale expiry", d);
    end

    a_lost_fall :
    assert property (@(posedge clk) disable iff (!rst_n) lost_fall_ok[d])
    else begin
      failures++;
      $error("temp_lost[%0d] cleared without a used sample", d);
    end
  end

  a_pwr_output :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_output_ok)
  else begin
    failures++;
    $error("pwr_valid %b, used sample %0d cycles ago %b", pwr_valid, FILTER_DELAY,
           pwr_used_q[FILTER_DELAY-1]);
  end

  a_temp_output :
  assert property (@(posedge clk) disable iff (!rst_n) temp_output_ok)
  else begin
    failures++;
    $error("temp_valid %b, used samples %0d cycles ago %b", temp_valid, FILTER_DELAY,
           temp_used_q[FILTER_DELAY-1]);
  end

  a_pwr_graph :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_graph_ok)
  else begin
    failures++;
    $error("power graph product differs from the coefficient table for x = %0d",
           $signed(pwr_graph_x_q));
  end

  a_temp_graph :
  assert property (@(posedge clk) disable iff (!rst_n) temp_graph_ok)
  else begin
    failures++;
    $error("temperature graph product differs from the coefficient table for x = %0d",
           $signed(temp_graph_x_q));
  end

endmodule
