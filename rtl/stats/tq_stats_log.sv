// Event log: captures events with their time and writes one per cycle into a 64-entry RAM.
module tq_stats_log
  import tq_pkg::*;
  import tq_csr_pkg::RANK_SLOTS;
(
    input logic clk,
    input logic rst_n,
    input logic [STAMP_W-1:0] now,
    input logic commit,
    input logic src_switch,
    input pwr_src_e pwr_src,
    input logic emergency,
    input logic [NUM_DIMMS-1:0][STEP_W-1:0] step,
    input logic [NUM_DIMMS-1:0] step_change,
    input logic [NUM_RANKS_TOTAL-1:0] urgent_rise,  // index s * NUM_RANKS + r
    input issue_t [NUM_SUBCH-1:0][NUM_PASS-1:0] lane,
    input logic pool_expiry,
    input logic [POOL_W-1:0] expiry_mw,  // borrowed budget dropped by the expiry
    input logic pool_issue,
    input logic [EPOCH_W-1:0] issue_epoch,
    input logic [NUM_TENANTS-1:0] reached,  // a tenant reached its limit
    input logic [NUM_TENANTS-1:0][TENANT_SUM_W-1:0] tenant_sum,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] mmt_reach,  // RAAMMT rise under steering
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][BANK_W-1:0] mmt_bank,
    input logic clear,  // empty the log, clear overflow
    input logic read,  // read entry index this cycle
    input logic [5:0] index,  // entry to read, 0 is the oldest
    output logic [6:0] count,
    output logic overflow,
    output logic [63:0] entry,  // the cycle after read
    output logic drop  // an event was lost this cycle
);

  localparam int unsigned DEPTH = 64;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned CODE_W = 8;
  localparam int unsigned ARG_W = 8;
  localparam int unsigned VALUE_W = 16;
  localparam int unsigned INFO_W = ARG_W + VALUE_W;

  // EVENT SOURCES
  localparam int unsigned E_COMMIT = 0;
  localparam int unsigned E_SOURCE = 1;
  localparam int unsigned E_EMERGENCY = 2;
  localparam int unsigned E_STEP0 = 3;
  localparam int unsigned E_URGENT0 = E_STEP0 + NUM_DIMMS;
  localparam int unsigned E_FORCED0 = E_URGENT0 + NUM_RANKS_TOTAL;
  localparam int unsigned E_EXPIRY = E_FORCED0 + NUM_SUBCH * NUM_PASS;
  localparam int unsigned E_ISSUE = E_EXPIRY + 1;
  localparam int unsigned E_TENANT0 = E_ISSUE + 1;
  localparam int unsigned E_MMT0 = E_TENANT0 + NUM_TENANTS;
  localparam int unsigned NUM_SOURCES = E_MMT0 + NUM_RANKS_TOTAL;
  localparam int unsigned SOURCE_W = $clog2(NUM_SOURCES);

  typedef enum logic [CODE_W-1:0] {
    CODE_COMMIT    = 8'd1,
    CODE_SOURCE    = 8'd2,
    CODE_EMERGENCY = 8'd3,
    CODE_STEP      = 8'd4,
    CODE_URGENT    = 8'd5,
    CODE_FORCED    = 8'd6,
    CODE_EXPIRY    = 8'd7,
    CODE_ISSUE     = 8'd8,
    CODE_TENANT    = 8'd9,
    CODE_MMT       = 8'd10
  } code_e;

  // CAPTURE
  // Events are registered once, so the source and step values after a change are taken in the
  // cycle after its strobe, when they have settled.
  logic [       NUM_SOURCES-1:0]                   seen_q;
  logic [           STAMP_W-1:0]                   now_q;
  logic                                            emergency_q;
  logic [NUM_SUBCH*NUM_PASS-1:0][       ARG_W-1:0] forced_arg_q;
  logic [NUM_SUBCH*NUM_PASS-1:0][     VALUE_W-1:0] forced_value_q;
  logic [            POOL_W-1:0]                   expiry_mw_q;
  logic [           EPOCH_W-1:0]                   issue_epoch_q;
  logic [       NUM_TENANTS-1:0][TENANT_SUM_W-1:0] tenant_sum_q;
  logic [   NUM_RANKS_TOTAL-1:0][      BANK_W-1:0] mmt_bank_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q      <= '0;
      emergency_q <= 1'b0;
    end else begin
      seen_q[E_COMMIT]    <= commit;
      seen_q[E_SOURCE]    <= src_switch;
      seen_q[E_EMERGENCY] <= emergency != emergency_q;
      emergency_q         <= emergency;
      for (int d = 0; d < NUM_DIMMS; d++) seen_q[E_STEP0+d] <= step_change[d];
      seen_q[E_URGENT0+:NUM_RANKS_TOTAL] <= urgent_rise;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int l = 0; l < NUM_PASS; l++) begin
          seen_q[E_FORCED0+s*NUM_PASS+l] <= lane[s][l].valid && lane[s][l].forced;
        end
      end
      seen_q[E_EXPIRY] <= pool_expiry;
      seen_q[E_ISSUE]  <= pool_issue;

      seen_q[E_TENANT0+:NUM_TENANTS] <= reached;
      seen_q[E_MMT0+:NUM_RANKS_TOTAL] <= mmt_reach;
    end
  end

  always_ff @(posedge clk) begin
    now_q         <= now;
    expiry_mw_q   <= expiry_mw;
    issue_epoch_q <= issue_epoch;
    tenant_sum_q  <= tenant_sum;
    mmt_bank_q    <= mmt_bank;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int l = 0; l < NUM_PASS; l++) begin
        forced_arg_q[s*NUM_PASS+l]   <= ARG_W'(s * RANK_SLOTS) + ARG_W'(lane[s][l].rank);
        forced_value_q[s*NUM_PASS+l] <= VALUE_W'(lane[s][l].cls);
      end
    end
  end

  // INFORMATION OF EACH SOURCE
  logic [NUM_SOURCES-1:0][INFO_W-1:0] info;
  logic [NUM_SOURCES-1:0][CODE_W-1:0] code;

  always_comb begin
    info[E_COMMIT]    = '0;
    code[E_COMMIT]    = CODE_COMMIT;
    info[E_SOURCE]    = {VALUE_W'(pwr_src), ARG_W'(0)};
    code[E_SOURCE]    = CODE_SOURCE;
    info[E_EMERGENCY] = {VALUE_W'(emergency_q), ARG_W'(0)};
    code[E_EMERGENCY] = CODE_EMERGENCY;
    for (int d = 0; d < NUM_DIMMS; d++) begin
      info[E_STEP0+d] = {VALUE_W'(step[d]), ARG_W'(d)};
      code[E_STEP0+d] = CODE_STEP;
    end
    for (int r = 0; r < NUM_RANKS_TOTAL; r++) begin
      info[E_URGENT0+r] = {VALUE_W'(1), ARG_W'(r / NUM_RANKS * RANK_SLOTS + r % NUM_RANKS)};
      code[E_URGENT0+r] = CODE_URGENT;
    end
    for (int f = 0; f < NUM_SUBCH * NUM_PASS; f++) begin
      info[E_FORCED0+f] = {forced_value_q[f], forced_arg_q[f]};
      code[E_FORCED0+f] = CODE_FORCED;
    end
    info[E_EXPIRY] = {VALUE_W'(expiry_mw_q), ARG_W'(0)};
    code[E_EXPIRY] = CODE_EXPIRY;
    info[E_ISSUE]  = {VALUE_W'(issue_epoch_q), ARG_W'(0)};
    code[E_ISSUE]  = CODE_ISSUE;
    for (int u = 0; u < NUM_TENANTS; u++) begin
      info[E_TENANT0+u] = {VALUE_W'(tenant_sum_q[u]), ARG_W'(u)};
      code[E_TENANT0+u] = CODE_TENANT;
    end
    for (int r = 0; r < NUM_RANKS_TOTAL; r++) begin
      info[E_MMT0+r] = {VALUE_W'(mmt_bank_q[r]), ARG_W'(r / NUM_RANKS * RANK_SLOTS + r % NUM_RANKS)};
      code[E_MMT0+r] = CODE_MMT;
    end
  end

  // PENDING EVENTS
  // One event of each source can wait. A second one of the same source before the first is
  // written is lost and counted as an overflow.
  logic [NUM_SOURCES-1:0]              pending_q;
  logic [NUM_SOURCES-1:0][STAMP_W-1:0] time_q;
  logic [NUM_SOURCES-1:0][ INFO_W-1:0] info_q;
  logic [NUM_SOURCES-1:0]              grant;
  logic [NUM_SOURCES-1:0]              collide;

  assign collide = seen_q & pending_q & ~grant;

  always_ff @(posedge clk) begin
    if (!rst_n) pending_q <= '0;
    else pending_q <= (pending_q & ~grant) | seen_q;
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < NUM_SOURCES; e++) begin
      if (seen_q[e] && !collide[e]) begin
        time_q[e] <= now_q;
        info_q[e] <= info[e];
      end
    end
  end

  // ROUND-ROBIN PICK
  logic [   SOURCE_W-1:0] next_q;
  logic [NUM_SOURCES-1:0] upper;
  logic [NUM_SOURCES-1:0] candidates;
  logic [   SOURCE_W-1:0] pick;
  logic                   any_pending;

  always_comb begin
    for (int e = 0; e < NUM_SOURCES; e++) upper[e] = pending_q[e] && SOURCE_W'(e) >= next_q;
    candidates = (upper != '0) ? upper : pending_q;
    pick = '0;
    for (int e = NUM_SOURCES - 1; e >= 0; e--) begin
      if (candidates[e]) pick = SOURCE_W'(e);
    end
    any_pending = pending_q != '0;
    grant = '0;
    grant[pick] = any_pending;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) next_q <= '0;
    else if (any_pending) next_q <= (pick == SOURCE_W'(NUM_SOURCES - 1)) ? '0 : pick + 1'b1;
  end

  // STORAGE
  logic [  PTR_W-1:0] head_q;
  logic [  PTR_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;
  logic               overflow_q;
  logic               full;
  logic               write;
  logic               write_drop;
  logic [       63:0] write_data;

  assign full       = count_q == COUNT_W'(DEPTH);
  assign write      = any_pending && !full;
  assign write_drop = any_pending && full;
  assign write_data = {info_q[pick], code[pick], time_q[pick]};
  assign drop       = write_drop || (collide != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q     <= '0;
      tail_q     <= '0;
      count_q    <= '0;
      overflow_q <= 1'b0;
    end else begin
      tail_q <= tail_q + PTR_W'(write);
      if (clear) begin
        head_q     <= tail_q + PTR_W'(write);
        count_q    <= '0;
        overflow_q <= drop;
      end else begin
        count_q    <= count_q + COUNT_W'(write);
        overflow_q <= overflow_q || drop;
      end
    end
  end

  // An entry at or past the count reads 0, judged when the read is launched, because the word
  // written in that cycle is not yet readable from the RAM.
  logic [63:0] ram_data;
  logic        entry_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) entry_valid_q <= 1'b0;
    else if (read) entry_valid_q <= COUNT_W'(index) < count_q;
  end

  tq_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(64)
  ) u_ram (
      .clk  (clk),
      .we   (write),
      .waddr(tail_q),
      .wdata(write_data),
      .re   (read),
      .raddr(head_q + index),
      .rdata(ram_data)
  );

  assign count    = count_q;
  assign overflow = overflow_q;
  assign entry    = entry_valid_q ? ram_data : '0;

endmodule
