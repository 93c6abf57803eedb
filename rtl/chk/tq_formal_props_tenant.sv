// Tenant windows on the issue bus against the ramped limits, as in the formal proof.
module tq_formal_props_tenant
  import tq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic bucket_end,
    input logic [$clog2(NUM_BUCKETS)-1:0] bucket,
    input logic tenant_mode,  // MODE.TENANT
    input logic [BUCKET_LEN_W-1:0] bucket_len,
    input logic [NUM_TENANTS-1:0][ACT_LIMIT_W-1:0] limit,  // ramped limits
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] min_share_ok,
    input logic [NUM_SUBCH-1:0][NUM_TENANTS-1:0][ALLOW_W-1:0] allow,
    input issue_t [NUM_SUBCH-1:0][NUM_PASS-1:0] lane
);

  localparam int unsigned BUCKET_W = $clog2(NUM_BUCKETS);
  localparam int unsigned MAX_ADD = NUM_SUBCH * NUM_PASS;
  localparam int unsigned ADD_W = $clog2(MAX_ADD + 1);
  localparam int unsigned COUNT_W = 16;  // wide enough for any bucket the tests run
  localparam int unsigned SUM_W = COUNT_W + BUCKET_W;
  localparam int unsigned ROOM_W = SUM_W + 1;

  // Failures are counted for testbenches that run on past the first one
  int unsigned                failures = 0;

  logic                       was_high;
  logic        [BUCKET_W-1:0] oldest;

  always_ff @(posedge clk) was_high <= rst_n;

  assign oldest = bucket + 1'b1;

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    // ACTIVATES OF THE TENANT
    // A plain pass is neither forced nor under its rank's minimum share
    logic [ADD_W-1:0] charged;
    logic [ADD_W-1:0] plain;

    always_comb begin
      charged = '0;
      plain   = '0;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int l = 0; l < NUM_PASS; l++) begin
          if (lane[s][l].valid && lane[s][l].cls == CLS_ACT && lane[s][l].tenant == TENANT_W'(t))
          begin
            charged = charged + 1'b1;
            if (!lane[s][l].forced && !min_share_ok[s][lane[s][l].rank]) plain = plain + 1'b1;
          end
        end
      end
    end

    // WINDOW HISTORY
    logic [NUM_BUCKETS-1:0][COUNT_W-1:0] all_count;
    logic [NUM_BUCKETS-1:0][COUNT_W-1:0] plain_count;
    logic [SUM_W-1:0] all_sum;
    logic [SUM_W-1:0] plain_sum;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        all_count   <= '0;
        plain_count <= '0;
      end else begin
        all_count[bucket]   <= all_count[bucket] + COUNT_W'(charged);
        plain_count[bucket] <= plain_count[bucket] + COUNT_W'(plain);
        if (bucket_end) begin
          all_count[oldest]   <= '0;
          plain_count[oldest] <= '0;
        end
      end
    end

    always_comb begin
      all_sum   = '0;
      plain_sum = '0;
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        all_sum   = all_sum + SUM_W'(all_count[b]);
        plain_sum = plain_sum + SUM_W'(plain_count[b]);
      end
    end

    // LIMIT BEHIND THE PERMITS
    logic                   bound;
    logic                   bound_q;
    logic [ACT_LIMIT_W-1:0] limit_q;
    logic [     ROOM_W-1:0] room;
    logic [     ROOM_W-1:0] head;
    logic [      ALLOW_W:0] allow_sum;
    logic                   last_bound;
    logic [ACT_LIMIT_W-1:0] last_limit;

    logic [ACT_LIMIT_W+1:0] ceiling;  // 4W

    assign ceiling = (ACT_LIMIT_W + 2)'(bucket_len) << 6;
    assign bound   = tenant_mode || (ACT_LIMIT_W + 2)'(limit[t]) < ceiling;

    always_ff @(posedge clk) begin
      bound_q <= bound;
      limit_q <= limit[t];
    end

    assign room = (ROOM_W'(limit_q) > ROOM_W'(all_sum)) ? ROOM_W'(limit_q) - ROOM_W'(all_sum) : '0;
    assign head = (room > ROOM_W'(MAX_ADD)) ? ROOM_W'(MAX_ADD) : room;
    assign allow_sum = (ALLOW_W + 1)'(allow[0][t]) + (ALLOW_W + 1)'(allow[1][t]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_bound <= 1'b0;
        last_limit <= '0;
      end else if (plain != '0) begin
        last_bound <= bound_q && was_high;
        last_limit <= limit_q;
      end
    end

    // ASSERTIONS
    a_tenant_split :
    assert property (@(posedge clk) disable iff (!rst_n)
      was_high && bound_q |-> ROOM_W'(allow_sum) <= head)
    else begin
      failures++;
      $error("tenant %0d: permits %0d + %0d above the headroom %0d", t, allow[0][t], allow[1][t],
             head);
    end

    a_tenant_unbound :
    assert property (@(posedge clk) disable iff (!rst_n)
      was_high && !bound_q |-> allow[0][t] == ALLOW_W'(NUM_PASS) &&
                               allow[1][t] == ALLOW_W'(NUM_PASS))
    else begin
      failures++;
      $error("tenant %0d: unbound with permits %0d and %0d", t, allow[0][t], allow[1][t]);
    end

    a_tenant_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      was_high && bound_q |-> ROOM_W'(plain) <= room)
    else begin
      failures++;
      $error("tenant %0d: %0d plain passes over a headroom of %0d", t, plain, room);
    end

    a_tenant_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      last_bound |-> plain_sum <= SUM_W'(last_limit))
    else begin
      failures++;
      $error("tenant %0d: %0d plain passes in the window over the limit %0d", t, plain_sum,
             last_limit);
    end
  end

endmodule
