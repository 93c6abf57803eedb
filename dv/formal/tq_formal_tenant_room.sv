// The tenant under proof, held from the first cycle, with its ramped limit and headroom.
module tq_formal_tenant_room
  import tq_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      started,
    input logic [TENANT_W-1:0]                       tenant,
    input cfg_t                                      cfg,
    input logic [NUM_TENANTS-1:0][  ACT_LIMIT_W-1:0] limits,  // ramped limits of tq_tenant
    input logic [NUM_TENANTS-1:0][TENANT_SUM_W-1:0]  sums,    // window readouts

    output logic                    was_high,    // out of reset in the cycle before
    output logic [ACT_LIMIT_W-1:0]  limit_q,     // limit behind the permits in force
    output logic                    bound_q,
    output logic [TENANT_SUM_W-1:0] window_sum,
    output logic [  ACT_LIMIT_W:0]  room         // max(0, limit_q - window_sum)
);

  localparam int unsigned ROOM_W = ACT_LIMIT_W + 1;

  // TENANT UNDER PROOF
  // Chosen freely and then held, so one proof covers every tenant of the build
  logic [TENANT_W-1:0] tenant_q;

  always_ff @(posedge clk) tenant_q <= tenant;

  always_comb begin
    assume (32'(tenant) < NUM_TENANTS);
    if (started) assume (tenant == tenant_q);
  end

  // RAMPED LIMIT
  // The tenant is bound unless MODE.TENANT is clear and its limit has reached the ceiling 4W
  logic [ACT_LIMIT_W-1:0] limit;
  logic [ACT_LIMIT_W+1:0] ceiling;
  logic                   bound;

  assign limit   = limits[tenant];
  assign ceiling = (ACT_LIMIT_W + 2)'(cfg.bucket_len) << 6;
  assign bound   = cfg.mode[MODE_TENANT] || (ACT_LIMIT_W + 2)'(limit) < ceiling;

  always_ff @(posedge clk) begin
    was_high <= rst_n;
    limit_q  <= limit;
    bound_q  <= bound;
  end

  // HEADROOM
  // The room max(0, L(t) - S(t)) is for the decision of cycle t + 1, and the window sum S(t) is
  // the registered readout of cycle t + 1.
  assign window_sum = sums[tenant];
  assign room = (ROOM_W'(limit_q) > ROOM_W'(window_sum)) ?
      ROOM_W'(limit_q) - ROOM_W'(window_sum) : '0;

endmodule
