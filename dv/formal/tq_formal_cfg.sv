// Active registers for the formal harnesses, with free commits of sanitized values at bucket ends.
module tq_formal_cfg
  import tq_pkg::*;
  import tq_csr_pkg::CFG_RESET;
(
    input logic clk,
    input logic rst_n,

    // Free timebase and commit request
    input logic bucket_end,
    input logic window_end,
    input logic period_end,
    input logic commit_request,

    // Free values a commit may bring
    input logic [DIST_W-1:0] tfaw,
    input logic [DIST_W-1:0] trrd_s,
    input logic [DIST_W-1:0] trrd_l,
    input logic [BOUND_W-1:0] starve_bound,
    input logic [TREFI_W-1:0] trefi,
    input logic [REF_LIMIT_W-1:0] postpone_limit,
    input logic [REF_LIMIT_W-1:0] pullin_limit,
    input logic [TIMEOUT_W-1:0] pullin_timeout,
    input logic [RAA_W-1:0] raaimt,
    input logic [RAA_W-1:0] raammt,
    input logic [RAA_W-1:0] raa_ref_dec,
    input logic [TEMP_W-1:0] temp_high,

    tq_cfg_if.csr cfg_if
);

  localparam int unsigned BUCKET_W = $clog2(NUM_BUCKETS);

  // SANITIZED RANGES
  localparam logic [DIST_W-1:0] TRRD_S_MIN = 8;
  localparam logic [BOUND_W-1:0] STARVE_MIN = 16;
  localparam logic [TREFI_W-1:0] TREFI_MIN = 64;
  localparam logic [REF_LIMIT_W-1:0] REF_LIMIT_MAX = 8;

  // TIMEBASE
  // Bucket ends are left free, which covers every BUCKET_LEN. The units under proof read none of
  // these strobes, so the freedom only widens what the proof covers.
  logic                commit;
  logic [BUCKET_W-1:0] bucket;

  assign commit = rst_n && bucket_end && commit_request;

  always_comb begin
    if (!rst_n) assume (!bucket_end);
    if (!bucket_end) assume (!window_end);
    if (!window_end) assume (!period_end);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) bucket <= '0;
    else if (bucket_end) bucket <= bucket + 1'b1;
  end

  // ACTIVE REGISTERS
  // Reset to the register reset values. A commit replaces the free fields at the end of its
  // bucket, and every other field keeps its reset value.
  cfg_t active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= CFG_RESET;
    end else if (commit) begin
      active.tfaw           <= tfaw;
      active.trrd_s         <= trrd_s;
      active.trrd_l         <= trrd_l;
      active.starve_bound   <= starve_bound;
      active.trefi          <= trefi;
      active.postpone_limit <= postpone_limit;
      active.pullin_limit   <= pullin_limit;
      active.pullin_timeout <= pullin_timeout;
      active.raaimt         <= raaimt;
      active.raammt         <= raammt;
      active.raa_ref_dec    <= raa_ref_dec;
      active.temp_high      <= temp_high;
    end
  end

  // The assumptions sit on the registers, so the induction never starts from a value out of range
  always_comb begin
    assume (active.trrd_s >= TRRD_S_MIN);
    assume (active.trrd_l >= active.trrd_s);
    assume (active.tfaw >= active.trrd_l);
    assume (active.starve_bound >= STARVE_MIN);
    assume (active.trefi >= TREFI_MIN);
    assume (active.postpone_limit != '0 && active.postpone_limit <= REF_LIMIT_MAX);
    assume (active.pullin_limit <= REF_LIMIT_MAX);
    assume (active.pullin_timeout != '0);
    assume (active.raaimt != '0);
    assume (active.raammt >= active.raaimt);
    assume (active.raa_ref_dec <= active.raammt);
  end

  assign cfg_if.cfg        = active;
  assign cfg_if.commit     = commit;
  assign cfg_if.bucket_end = bucket_end;
  assign cfg_if.window_end = window_end;
  assign cfg_if.period_end = period_end;
  assign cfg_if.bucket     = bucket;

endmodule
