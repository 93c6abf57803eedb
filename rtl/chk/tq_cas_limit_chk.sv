// Bound checks of tq_cas_limit on credit bounds, permit ranges and honoured permits.
module tq_cas_limit_chk
  import tq_pkg::*;
#(
    parameter int unsigned CREDIT_W = 20
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input issue_t      [NUM_SUBCH-1:0][NUM_PASS-1:0] lane,
    input logic        [NUM_SUBCH-1:0][  RATE_W-1:0] rd_rate,
    input logic        [NUM_SUBCH-1:0][  RATE_W-1:0] wr_rate,
    input logic        [NUM_SUBCH-1:0][ DEPTH_W-1:0] rd_depth,
    input logic        [NUM_SUBCH-1:0][ DEPTH_W-1:0] wr_depth,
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
  int rd_before[NUM_SUBCH];
  int wr_before[NUM_SUBCH];

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
    rd_rate_q  <= rd_rate;
    wr_rate_q  <= wr_rate;
    rd_depth_q <= rd_depth;
    wr_depth_q <= wr_depth;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      rd_before[s] <= int'(rd_credit[s]);
      wr_before[s] <= int'(wr_credit[s]);
    end
  end

  // VIOLATIONS
  logic [NUM_SUBCH-1:0] allow_range;
  logic [NUM_SUBCH-1:0] credit_range;
  logic [NUM_SUBCH-1:0] allow_mismatch;
  logic [NUM_SUBCH-1:0] not_transparent;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0] col_unpermitted;

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int rd_cap;
      int wr_cap;
      int reads;
      int writes;
      rd_cap = int'(rd_depth_q[s]) * ONE;
      wr_cap = int'(wr_depth_q[s]) * ONE;
      allow_range[s] = int'(rd_allow[s]) > ALLOW_MAX || int'(wr_allow[s]) > ALLOW_MAX ||
                       int'(emer_rd_allow[s]) > ALLOW_MAX || int'(emer_wr_allow[s]) > ALLOW_MAX;
      credit_range[s] = live_q && (
          int'(rd_credit[s]) > rd_cap || int'(rd_credit[s]) < -rd_cap ||
          int'(wr_credit[s]) > wr_cap || int'(wr_credit[s]) < -wr_cap ||
          int'(emer_rd_credit[s]) > rd_cap || int'(emer_rd_credit[s]) < -rd_cap ||
          int'(emer_wr_credit[s]) > wr_cap || int'(emer_wr_credit[s]) < -wr_cap);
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
          "subchannel %0d credit outside its floor and cap: rd %0d wr %0d emer %0d %0d",
          s,
          rd_credit[s],
          wr_credit[s],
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
