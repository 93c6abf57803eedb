// Bound checks of tq_cas_limit: credit updates, permits and the column bound.
module tq_cas_limit_chk
  import tq_pkg::*;
#(
    parameter int unsigned CREDIT_W = 24
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input issue_t      [NUM_SUBCH-1:0][NUM_PASS-1:0] lane,
    input logic        [NUM_SUBCH-1:0][  RATE_W-1:0] rd_rate,
    input logic        [NUM_SUBCH-1:0][  RATE_W-1:0] wr_rate,
    input logic        [NUM_SUBCH-1:0][ DEPTH_W-1:0] rd_depth,
    input logic        [NUM_SUBCH-1:0][ DEPTH_W-1:0] wr_depth,
    input logic        [   RATE_W-1:0]               emer_rd_rate,
    input logic        [   RATE_W-1:0]               emer_wr_rate,
    input logic                                      emergency,
    input logic signed [ CREDIT_W-1:0]               rd_credit     [NUM_SUBCH],
    input logic signed [ CREDIT_W-1:0]               wr_credit     [NUM_SUBCH],
    input logic signed [ CREDIT_W-1:0]               emer_rd_credit[NUM_SUBCH],
    input logic signed [ CREDIT_W-1:0]               emer_wr_credit[NUM_SUBCH],
    input logic        [NUM_SUBCH-1:0][ ALLOW_W-1:0] rd_allow,
    input logic        [NUM_SUBCH-1:0][ ALLOW_W-1:0] wr_allow,
    input logic        [NUM_SUBCH-1:0][ ALLOW_W-1:0] emer_rd_allow,
    input logic        [NUM_SUBCH-1:0][ ALLOW_W-1:0] emer_wr_allow
);

  localparam int ONE = 256;
  localparam int ALLOW_MAX = NUM_PASS;
  localparam int FULL_RATE = 2 * ONE;
  localparam longint SATURATED = -(longint'(1) << (CREDIT_W - 1));
  localparam int NUM_CREDITS = 4;  // read, write, emergency read, emergency write

  // Failures are counted for the summary at the end of the run. A credit at its saturation value
  // is legal and no failure: the credits at it are counted apart, once a cycle each.
  int unsigned failures = 0;
  int unsigned saturations;  // 2-state, 0 from the start
  longint unsigned bound_checks;  // credit-cycles whose intervals a_bound checked

  function automatic int allow_of(input int credit);
    if (credit < 0) return 0;
    return (credit / ONE > ALLOW_MAX) ? ALLOW_MAX : credit / ONE;
  endfunction

  // VALUES OF THE PREVIOUS CYCLE
  // The first update after reset applies the active depth, so bounds hold from the second cycle.
  logic live_q;
  logic [NUM_SUBCH-1:0][RATE_W-1:0] rd_rate_q;
  logic [NUM_SUBCH-1:0][RATE_W-1:0] wr_rate_q;
  logic [NUM_SUBCH-1:0][DEPTH_W-1:0] rd_depth_q;
  logic [NUM_SUBCH-1:0][DEPTH_W-1:0] wr_depth_q;
  logic [RATE_W-1:0] emer_rd_rate_q;
  logic [RATE_W-1:0] emer_wr_rate_q;
  logic emergency_q;
  int rd_before[NUM_SUBCH];
  int wr_before[NUM_SUBCH];
  int emer_rd_before[NUM_SUBCH];
  int emer_wr_before[NUM_SUBCH];
  int rd_charge_q[NUM_SUBCH];
  int wr_charge_q[NUM_SUBCH];

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
    rd_rate_q <= rd_rate;
    wr_rate_q <= wr_rate;
    rd_depth_q <= rd_depth;
    wr_depth_q <= wr_depth;
    emer_rd_rate_q <= emer_rd_rate;
    emer_wr_rate_q <= emer_wr_rate;
    emergency_q <= emergency;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      rd_before[s] <= int'(rd_credit[s]);
      wr_before[s] <= int'(wr_credit[s]);
      emer_rd_before[s] <= int'(emer_rd_credit[s]);
      emer_wr_before[s] <= int'(emer_wr_credit[s]);
    end
  end

  // CHARGES OF THE PREVIOUS CYCLE
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int reads;
      int writes;
      reads  = 0;
      writes = 0;
      for (int l = 0; l < NUM_PASS; l++) begin
        if (lane[s][l].valid && lane[s][l].cls == CLS_RD) reads++;
        if (lane[s][l].valid && lane[s][l].cls == CLS_WR) writes++;
      end
      rd_charge_q[s] <= reads;
      wr_charge_q[s] <= writes;
    end
  end

  // Charge, refill, floor and cap
  function automatic longint credit_after(input int level_before, input int charge, input int rate,
                                          input int cap, input longint floor_level);
    longint level;
    level = longint'(level_before) - longint'(charge) * ONE + longint'(rate);
    if (level < floor_level) level = floor_level;
    if (level > longint'(cap)) level = longint'(cap);
    return level;
  endfunction

  // The emergency credits keep their debt only in a cycle with the emergency level high
  function automatic longint emer_floor(input bit high, input int rate, input int cap);
    return high ? SATURATED : longint'(rate) - longint'(cap);
  endfunction

  // VIOLATIONS
  logic [NUM_SUBCH-1:0] allow_range;
  logic [NUM_SUBCH-1:0] credit_range;
  // A credit at its saturation value is no violation. The flag is for testbenches.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_SUBCH-1:0] credit_saturated;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_SUBCH-1:0] credit_update;
  logic [NUM_SUBCH-1:0] emer_update;
  logic [NUM_SUBCH-1:0] allow_mismatch;
  logic [NUM_SUBCH-1:0] not_transparent;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0] col_unpermitted;

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int rd_cap;
      int wr_cap;
      int reads;
      int writes;
      longint rd_expected;
      longint wr_expected;
      longint emer_rd_expected;
      longint emer_wr_expected;
      longint emer_rd_floor;
      longint emer_wr_floor;
      rd_cap = int'(rd_depth_q[s]) * ONE;
      wr_cap = int'(wr_depth_q[s]) * ONE;
      allow_range[s] = int'(rd_allow[s]) > ALLOW_MAX || int'(wr_allow[s]) > ALLOW_MAX ||
                       int'(emer_rd_allow[s]) > ALLOW_MAX || int'(emer_wr_allow[s]) > ALLOW_MAX;
      credit_range[s] = live_q && (int'(rd_credit[s]) > rd_cap || int'(wr_credit[s]) > wr_cap ||
                                   int'(emer_rd_credit[s]) > rd_cap ||
                                   int'(emer_wr_credit[s]) > wr_cap);
      credit_saturated[s] = live_q && (longint'(rd_credit[s]) == SATURATED ||
                                       longint'(wr_credit[s]) == SATURATED ||
                                       longint'(emer_rd_credit[s]) == SATURATED ||
                                       longint'(emer_wr_credit[s]) == SATURATED);
      rd_expected =
          credit_after(rd_before[s], rd_charge_q[s], int'(rd_rate_q[s]), rd_cap, SATURATED);
      wr_expected =
          credit_after(wr_before[s], wr_charge_q[s], int'(wr_rate_q[s]), wr_cap, SATURATED);
      emer_rd_floor = emer_floor(emergency_q, int'(emer_rd_rate_q), rd_cap);
      emer_wr_floor = emer_floor(emergency_q, int'(emer_wr_rate_q), wr_cap);
      emer_rd_expected = credit_after(emer_rd_before[s], rd_charge_q[s], int'(emer_rd_rate_q),
                                      rd_cap, emer_rd_floor);
      emer_wr_expected = credit_after(emer_wr_before[s], wr_charge_q[s], int'(emer_wr_rate_q),
                                      wr_cap, emer_wr_floor);
      credit_update[s] = live_q && (longint'(rd_credit[s]) != rd_expected ||
                                    longint'(wr_credit[s]) != wr_expected);
      emer_update[s] = live_q && (longint'(emer_rd_credit[s]) != emer_rd_expected ||
                                  longint'(emer_wr_credit[s]) != emer_wr_expected);
      allow_mismatch[s] = live_q && (int'(rd_allow[s]) != allow_of(int'(rd_credit[s])) ||
                                     int'(wr_allow[s]) != allow_of(int'(wr_credit[s])) ||
                                     int'(emer_rd_allow[s]) != allow_of(int'(emer_rd_credit[s])) ||
                                     int'(emer_wr_allow[s]) != allow_of(int'(emer_wr_credit[s])));
      not_transparent[s] = live_q && (
          (int'(rd_rate_q[s]) == FULL_RATE && rd_depth_q[s] >= DEPTH_W'(2) &&
           rd_before[s] >= FULL_RATE && int'(rd_allow[s]) != ALLOW_MAX) ||
          (int'(wr_rate_q[s]) == FULL_RATE && wr_depth_q[s] >= DEPTH_W'(2) &&
           wr_before[s] >= FULL_RATE && int'(wr_allow[s]) != ALLOW_MAX));

      // Reads and writes the credit did not permit must be exempt or forced
      reads = 0;
      writes = 0;
      for (int l = 0; l < NUM_PASS; l++) begin
        col_unpermitted[s][l] = 1'b0;
        if (lane[s][l].valid && lane[s][l].cls == CLS_RD) begin
          reads++;
          col_unpermitted[s][l] = live_q && !lane[s][l].exempt && !lane[s][l].forced &&
                                  int'(rd_allow[s]) < reads;
        end
        if (lane[s][l].valid && lane[s][l].cls == CLS_WR) begin
          writes++;
          col_unpermitted[s][l] = live_q && !lane[s][l].exempt && !lane[s][l].forced &&
                                  int'(wr_allow[s]) < writes;
        end
      end
    end
  end

  // COLUMN BOUND OVER EVERY INTERVAL
  // Over cycles a to b, with P the reads (or writes) that are neither exempt nor forced, 256 P is
  // at most 256 D(a - 1) plus the rates R(a) to R(b - 1), which is within the bound of the
  // specification. The emergency credits obey it over every interval with the emergency level
  // high from a to b. It holds at the saturation value too: the floor acts only on a credit below
  // -2^23 + 512, whose permit is 0, so the charges it drops are all of exempt and forced passes.
  // With Y(t) the sum of 256 P - R up to cycle t, the key of start a is Y(a - 1) + 256 D(a - 1),
  // and every interval that ends in cycle b is checked against the least key of its starts. Y
  // restarts at reset, and a start needs the cycle before it out of reset.
  longint sum_q[NUM_SUBCH][NUM_CREDITS];  // Y of the cycle before
  longint least_q[NUM_SUBCH][NUM_CREDITS];  // least key of the starts up to the cycle before
  logic least_valid_q[NUM_SUBCH][NUM_CREDITS];
  longint sum_now[NUM_SUBCH][NUM_CREDITS];
  longint least_now[NUM_SUBCH][NUM_CREDITS];
  logic least_valid_now[NUM_SUBCH][NUM_CREDITS];
  longint bound_excess[NUM_SUBCH][NUM_CREDITS];
  logic [NUM_SUBCH-1:0][NUM_CREDITS-1:0] bound_checked;
  logic [NUM_SUBCH-1:0][NUM_CREDITS-1:0] bound_over;
  logic [NUM_SUBCH-1:0] credit_bound;
  int unsigned saturated_count;  // credits at the saturation value in this cycle

  always_comb begin
    saturated_count = 0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int plain[2];
      plain = '{0, 0};
      for (int l = 0; l < NUM_PASS; l++) begin
        if (lane[s][l].valid && !lane[s][l].exempt && !lane[s][l].forced) begin
          if (lane[s][l].cls == CLS_RD) plain[0]++;
          if (lane[s][l].cls == CLS_WR) plain[1]++;
        end
      end
      for (int k = 0; k < NUM_CREDITS; k++) begin
        longint rate;
        longint cap;
        logic   high;
        logic   start_valid;
        rate = (k == 0) ? longint'(rd_rate[s]) : (k == 1) ? longint'(wr_rate[s]) :
            (k == 2) ? longint'(emer_rd_rate) : longint'(emer_wr_rate);
        cap = longint'(ONE) * ((k % 2 == 0) ? longint'(rd_depth[s]) : longint'(wr_depth[s]));
        high = k < 2 || emergency;
        start_valid = high && least_valid_q[s][k];
        bound_excess[s][k] = sum_q[s][k] + longint'(ONE * plain[k%2]) - least_q[s][k];
        bound_checked[s][k] = rst_n && start_valid;
        bound_over[s][k] = bound_checked[s][k] && bound_excess[s][k] > 0;
        sum_now[s][k] = rst_n ? sum_q[s][k] + longint'(ONE * plain[k%2]) - rate : 0;
        least_now[s][k] = sum_now[s][k] + cap;
        if (start_valid && least_q[s][k] < least_now[s][k]) least_now[s][k] = least_q[s][k];
        least_valid_now[s][k] = rst_n;
      end
      credit_bound[s] = |bound_over[s];
      if (live_q) begin
        saturated_count += (longint'(rd_credit[s]) == SATURATED) ? 1 : 0;
        saturated_count += (longint'(wr_credit[s]) == SATURATED) ? 1 : 0;
        saturated_count += (longint'(emer_rd_credit[s]) == SATURATED) ? 1 : 0;
        saturated_count += (longint'(emer_wr_credit[s]) == SATURATED) ? 1 : 0;
      end
    end
  end

  always_ff @(posedge clk) begin
    sum_q <= sum_now;
    least_q <= least_now;
    least_valid_q <= least_valid_now;
    bound_checks <= bound_checks + longint'($countones(bound_checked));
    if (rst_n) saturations <= saturations + saturated_count;
  end

  // ASSERTIONS
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    a_allow_range :
    assert property (@(posedge clk) disable iff (!rst_n) !allow_range[s])
    else begin
      failures++;
      $error("subchannel %0d column allow above %0d", s, ALLOW_MAX);
    end

    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) !credit_range[s])
    else begin
      failures++;
      $error("subchannel %0d credit above its cap: rd %0d wr %0d emer %0d %0d", s, rd_credit[s],
             wr_credit[s], emer_rd_credit[s], emer_wr_credit[s]);
    end

    a_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) !credit_bound[s])
    else begin
      failures++;
      $error(
          "subchannel %0d column bound exceeded (excess /256 over D and the rates: rd %0d wr %0d emer %0d %0d)",
          s, bound_excess[s][0], bound_excess[s][1], bound_excess[s][2], bound_excess[s][3]);
    end

    a_credit_update :
    assert property (@(posedge clk) disable iff (!rst_n) !credit_update[s])
    else begin
      failures++;
      $error("subchannel %0d credit did not keep its debt: rd %0d wr %0d", s, rd_credit[s],
             wr_credit[s]);
    end

    a_emer_credit_update :
    assert property (@(posedge clk) disable iff (!rst_n) !emer_update[s])
    else begin
      failures++;
      $error("subchannel %0d emergency credit off its update (emergency %0b): rd %0d wr %0d", s,
             emergency_q, emer_rd_credit[s], emer_wr_credit[s]);
    end

    a_allow_credit :
    assert property (@(posedge clk) disable iff (!rst_n) !allow_mismatch[s])
    else begin
      failures++;
      $error("subchannel %0d column allow does not follow its credit", s);
    end

    a_transparent :
    assert property (@(posedge clk) disable iff (!rst_n) !not_transparent[s])
    else begin
      failures++;
      $error("subchannel %0d full rate gave an allow below %0d", s, ALLOW_MAX);
    end

    for (genvar l = 0; l < NUM_PASS; l++) begin : g_lane
      a_col_permitted :
      assert property (@(posedge clk) disable iff (!rst_n) !col_unpermitted[s][l])
      else begin
        failures++;
        $error("read or write on lane %0d.%0d passed without a credit permit", s, l);
      end
    end
  end

  final
    $display(
        "SUMMARY %m saturated_credit_cycles=%0d bound_checks=%0d failures=%0d",
        saturations,
        bound_checks,
        failures
    );

endmodule
