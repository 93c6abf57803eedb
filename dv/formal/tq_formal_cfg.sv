// Active registers for the formal harnesses, with free commits of sanitized values at bucket ends.
module tq_formal_cfg
  import tq_pkg::*;
  import tq_csr_pkg::CFG_RESET;
#(
    parameter bit          BUDGET         = 1'b0,  // commit the budget fields too
    parameter int unsigned MAX_BUCKET_LEN = 0,     // longest bucket in cycles, 0 for no bound
    localparam int unsigned AGE_W = (MAX_BUCKET_LEN > 1) ? $clog2(MAX_BUCKET_LEN) : 1
) (
    input logic clk,
    input logic rst_n,

    // Free timebase and commit request
    input logic bucket_end,
    input logic window_end,
    input logic period_end,
    input logic commit_request,
    input cfg_t commit_value,  // free, of which a commit takes the fields below

    output logic             started,     // past the first cycle, which is in reset
    output logic [AGE_W-1:0] bucket_age,  // cycles since the last bucket end
    tq_cfg_if.csr            cfg_if
);

  localparam int unsigned BUCKET_W = $clog2(NUM_BUCKETS);

  // SANITIZED RANGES
  // A tenant limit is at most 4C, which is never above 4 x 16 x 256
  localparam logic [DIST_W-1:0] TRRD_S_MIN = 8;
  localparam logic [BOUND_W-1:0] STARVE_MIN = 16;
  localparam logic [TREFI_W-1:0] TREFI_MIN = 64;
  localparam logic [REF_LIMIT_W-1:0] REF_LIMIT_MAX = 8;
  localparam logic [BUCKET_LEN_W-1:0] BUCKET_LEN_MIN = 4;
  localparam logic [BUCKET_LEN_W-1:0] BUCKET_LEN_MAX = 256;
  localparam logic [ACT_LIMIT_W-1:0] TENANT_LIMIT_MAX = 16384;

  // INITIAL RESET
  logic past_first = 1'b0;

  always_ff @(posedge clk) past_first <= 1'b1;

  assign started = past_first;

  always_comb begin
    if (!started) assume (!rst_n);
  end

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

  // BUCKETS OF AT MOST MAX_BUCKET_LEN CYCLES
  // Bucket ends stay free otherwise, so every BUCKET_LEN and every commit of it is covered
  always_ff @(posedge clk) begin
    if (!rst_n || bucket_end) bucket_age <= '0;
    else bucket_age <= bucket_age + 1'b1;
  end

  if (MAX_BUCKET_LEN != 0) begin : g_bucket_bound
    always_comb begin
      if (rst_n && bucket_age == AGE_W'(MAX_BUCKET_LEN - 1)) assume (bucket_end);
    end
  end

  // ACTIVE REGISTERS
  // Reset to the register reset values. A commit replaces the free fields at the end of its
  // bucket, and every other field keeps its reset value.
  cfg_t active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= CFG_RESET;
    end else if (commit) begin
      active.tfaw           <= commit_value.tfaw;
      active.trrd_s         <= commit_value.trrd_s;
      active.trrd_l         <= commit_value.trrd_l;
      active.starve_bound   <= commit_value.starve_bound;
      active.trefi          <= commit_value.trefi;
      active.postpone_limit <= commit_value.postpone_limit;
      active.pullin_limit   <= commit_value.pullin_limit;
      active.pullin_timeout <= commit_value.pullin_timeout;
      active.raaimt         <= commit_value.raaimt;
      active.raammt         <= commit_value.raammt;
      active.raa_ref_dec    <= commit_value.raa_ref_dec;
      active.temp_high      <= commit_value.temp_high;
      active.rh_hot         <= commit_value.rh_hot;
      active.rh_gap         <= commit_value.rh_gap;
      active.rh_burst       <= commit_value.rh_burst;
      active.mode[MODE_RH_STEER] <= commit_value.mode[MODE_RH_STEER];
      if (BUDGET) begin
        active.mode             <= commit_value.mode;
        active.bucket_len       <= commit_value.bucket_len;
        active.ramp_act         <= commit_value.ramp_act;
        active.min_share        <= commit_value.min_share;
        active.emer_act_limit   <= commit_value.emer_act_limit;
        active.tenant_map       <= commit_value.tenant_map;
        active.tenant_act_limit <= commit_value.tenant_act_limit;
      end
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
    assume (active.rh_hot != '0);
    assume (active.rh_hot < active.raammt || active.rh_hot == RAA_W'(1));
    assume (active.rh_gap != '0);
    assume (active.rh_burst != '0);
  end

  if (BUDGET) begin : g_budget
    always_comb begin
      assume (active.bucket_len >= BUCKET_LEN_MIN && active.bucket_len <= BUCKET_LEN_MAX);
      assume (active.ramp_act != '0);
      for (int t = 0; t < NUM_TENANTS; t++) begin
        assume (active.tenant_act_limit[t] != '0);
        assume (active.tenant_act_limit[t] <= TENANT_LIMIT_MAX);
      end
    end
  end

  assign cfg_if.cfg        = active;
  assign cfg_if.commit     = commit;
  assign cfg_if.bucket_end = bucket_end;
  assign cfg_if.window_end = window_end;
  assign cfg_if.period_end = period_end;
  assign cfg_if.bucket     = bucket;

endmodule
