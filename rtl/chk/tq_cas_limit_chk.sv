// Bound checks of tq_cas_limit on credit updates, permit ranges and honoured permits.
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
  logic [NUM_SUBCH-1:0] credit_saturated;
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

  // ASSERTIONS
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    a_allow_range :
    assert property (@(posedge clk) disable iff (!rst_n) !allow_range[s])
    else $error("subchannel %0d column allow above %0d", s, ALLOW_MAX);

    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) !credit_range[s])
    else
      $error(
          "subchannel %0d credit above its cap: rd %0d wr %0d emer %0d %0d",
          s,
          rd_credit[s],
          wr_credit[s],
          emer_rd_credit[s],
          emer_wr_credit[s]
      );

    // A saturated credit has lost charges, so the column bound no longer holds
    a_credit_saturated :
    assert property (@(posedge clk) disable iff (!rst_n) !credit_saturated[s])
    else $error("subchannel %0d credit reached its saturation value", s);

    a_credit_update :
    assert property (@(posedge clk) disable iff (!rst_n) !credit_update[s])
    else
      $error(
          "subchannel %0d credit did not keep its debt: rd %0d wr %0d",
          s,
          rd_credit[s],
          wr_credit[s]
      );

    a_emer_credit_update :
    assert property (@(posedge clk) disable iff (!rst_n) !emer_update[s])
    else
      $error(
          "subchannel %0d emergency credit off its update (emergency %0b): rd %0d wr %0d",
          s,
          emergency_q,
          emer_rd_credit[s],
          emer_wr_credit[s]
      );

    a_allow_credit :
    assert property (@(posedge clk) disable iff (!rst_n) !allow_mismatch[s])
    else $error("subchannel %0d column allow does not follow its credit", s);

    a_transparent :
    assert property (@(posedge clk) disable iff (!rst_n) !not_transparent[s])
    else $error("subchannel %0d full rate gave an allow below %0d", s, ALLOW_MAX);

    for (genvar l = 0; l < NUM_PASS; l++) begin : g_lane
      a_col_permitted :
      assert property (@(posedge clk) disable iff (!rst_n) !col_unpermitted[s][l])
      else $error("read or write on lane %0d.%0d passed without a credit permit", s, l);
    end
  end

endmodule
