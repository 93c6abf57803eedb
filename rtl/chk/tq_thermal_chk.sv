// Bound checks of tq_thermal: emergency filter, step range and changes, power-down requests.
module tq_thermal_chk
  import tq_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic [          1:0]                filter,
    input logic                                synced,
    input logic                                emergency,
    input logic                                emergency_rise,
    input logic [NUM_DIMMS-1:0][   STEP_W-1:0] step,
    input logic [NUM_DIMMS-1:0]                step_change,
    input logic                                capped,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] offered,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] pd_req
);

  localparam int unsigned RUN_MAX = 7;
  localparam int unsigned RUN_LEN_W = 3;
  localparam logic [STEP_W-1:0] TOP_STEP = STEP_W'(THERM_STEPS);

  // Failures are counted for testbenches that run on past the first one
  int unsigned                                failures = 0;

  // PREVIOUS CYCLE
  // Runs count the cycles up to the previous one with the synchronized input at one level.
  logic        [RUN_LEN_W-1:0]                high_run_q;
  logic        [RUN_LEN_W-1:0]                low_run_q;
  logic        [RUN_LEN_W-1:0]                length_q;  // F of the previous cycle
  logic                                       emergency_q;
  logic        [NUM_DIMMS-1:0][   STEP_W-1:0] step_q;
  logic                                       capped_q;
  logic        [NUM_SUBCH-1:0][NUM_RANKS-1:0] offered_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_run_q  <= '0;
      low_run_q   <= RUN_LEN_W'(RUN_MAX);
      length_q    <= RUN_LEN_W'(1);
      emergency_q <= 1'b0;
      step_q      <= '0;
      capped_q    <= 1'b0;
      offered_q   <= '0;
    end else begin
      if (synced) begin
        high_run_q <= (high_run_q == RUN_LEN_W'(RUN_MAX)) ? high_run_q : high_run_q + 1'b1;
        low_run_q  <= '0;
      end else begin
        low_run_q  <= (low_run_q == RUN_LEN_W'(RUN_MAX)) ? low_run_q : low_run_q + 1'b1;
        high_run_q <= '0;
      end
      length_q    <= RUN_LEN_W'(filter) + 1'b1;
      emergency_q <= emergency;
      step_q      <= step;
      capped_q    <= capped;
      offered_q   <= offered;
    end
  end

  // EMERGENCY FILTER
  a_emergency_rise_filtered :
  assert property (@(posedge clk) disable iff (!rst_n)
    (emergency && !emergency_q) |-> high_run_q >= length_q)
  else begin
    failures++;
    $error("emergency rose after %0d synchronized high cycles, filter %0d", high_run_q, length_q);
  end

  a_emergency_fall_filtered :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!emergency && emergency_q) |-> low_run_q >= length_q)
  else begin
    failures++;
    $error("emergency fell after %0d synchronized low cycles, filter %0d", low_run_q, length_q);
  end

  a_emergency_follows_high :
  assert property (@(posedge clk) disable iff (!rst_n) high_run_q >= length_q |-> emergency)
  else begin
    failures++;
    $error("emergency low after %0d synchronized high cycles", high_run_q);
  end

  a_emergency_follows_low :
  assert property (@(posedge clk) disable iff (!rst_n) low_run_q >= length_q |-> !emergency)
  else begin
    failures++;
    $error("emergency high after %0d synchronized low cycles", low_run_q);
  end

  a_emergency_rise_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    emergency_rise == (emergency && !emergency_q))
  else begin
    failures++;
    $error("emergency_rise %0d does not match the level", emergency_rise);
  end

  // STEPS
  for (genvar d = 0; d < NUM_DIMMS; d++) begin : g_dimm
    a_step_range :
    assert property (@(posedge clk) disable iff (!rst_n) step[d] <= TOP_STEP)
    else begin
      failures++;
      $error("step of DIMM %0d is %0d", d, step[d]);
    end

    a_step_change :
    assert property (@(posedge clk) disable iff (!rst_n) step_change[d] == (step[d] != step_q[d]))
    else begin
      failures++;
      $error("step_change of DIMM %0d is %0d, step %0d to %0d", d, step_change[d], step_q[d],
             step[d]);
    end
  end

  // POWER-DOWN REQUESTS
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      a_pd_under_cap :
      assert property (@(posedge clk) disable iff (!rst_n) pd_req[s][r] |-> capped_q)
      else begin
        failures++;
        $error("pd_req of subchannel %0d rank %0d with no cap", s, r);
      end

      a_pd_idle :
      assert property (@(posedge clk) disable iff (!rst_n) pd_req[s][r] |-> !offered_q[s][r])
      else begin
        failures++;
        $error("pd_req of subchannel %0d rank %0d after an offer", s, r);
      end
    end
  end

  // RESET
  // The emergency level is its flop, so it can keep its old value in the first reset cycle.
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !emergency_rise && step == '0 && step_change == '0 && pd_req == '0)
  else begin
    failures++;
    $error("thermal output not 0 in reset");
  end

  a_reset_emergency :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !emergency)
  else begin
    failures++;
    $error("emergency level still high in the second reset cycle");
  end

endmodule
