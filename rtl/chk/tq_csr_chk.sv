// Protocol and commit checks for tq_csr.
module tq_csr_chk
  import tq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input cfg_t cfg,
    input logic commit,
    input logic bucket_end,
    input logic pending
);

  // Commit latency bound, counted from the first pending cycle
  localparam int unsigned SANITIZE_MAX = 64;
  localparam int unsigned AGE_W = 10;

  logic [AGE_W-1:0] pending_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !pending) begin
      pending_age_q <= '0;
    end else if (pending_age_q != '1) begin
      pending_age_q <= pending_age_q + 1'b1;
    end
  end

  // APB
  a_pready_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> (psel && penable))
  else $error("PREADY outside an access phase");

  a_pslverr_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("PSLVERR without PREADY");

  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("PREADY high in reset");

  a_irq_reset :
  assert property (@(posedge clk) !rst_n |-> !irq)
  else $error("irq high in reset");

  // COMMIT
  a_active_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !commit |=> $stable(cfg))
  else $error("active set changed outside a commit");

  a_commit_bucket_end :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> bucket_end)
  else $error("commit outside a bucket end");

  a_commit_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> pending)
  else $error("commit with nothing pending");

  a_pending_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (pending && !commit) |=> pending)
  else $error("pending cleared without a commit");

  // CONSISTENCY OF THE ACTIVE SET
  // The reset values obey the rules too, so these hold in every cycle.
  function automatic logic share_fits(input logic [ACT_LIMIT_W-1:0] share,
                                      input logic [NUM_SUBCH-1:0][ACT_LIMIT_W-1:0] subch,
                                      input logic [ACT_LIMIT_W-1:0] chan);
    int smallest;
    int per_chan;
    smallest = int'(subch[0]);
    for (int s = 1; s < NUM_SUBCH; s++) begin
      if (int'(subch[s]) < smallest) smallest = int'(subch[s]);
    end
    smallest = (smallest / NUM_RANKS > 1) ? smallest / NUM_RANKS : 1;
    per_chan = (int'(chan) / (NUM_SUBCH * NUM_RANKS) > 1) ? int'(chan) / (NUM_SUBCH * NUM_RANKS) : 1;
    return int'(share) <= smallest && int'(share) <= per_chan;
  endfunction

  function automatic logic bound_serves(input logic [BOUND_W-1:0] bound,
                                        input logic [NUM_SUBCH-1:0][RATE_W-1:0] rd_rate,
                                        input logic [NUM_SUBCH-1:0][RATE_W-1:0] wr_rate);
    int slowest;
    slowest = int'(rd_rate[0]);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      if (int'(rd_rate[s]) < slowest) slowest = int'(rd_rate[s]);
      if (int'(wr_rate[s]) < slowest) slowest = int'(wr_rate[s]);
    end
    return int'(bound) * slowest >= NUM_RANKS * 256;
  endfunction

  a_share_fits :
  assert property (@(posedge clk) disable iff (!rst_n) share_fits(
      cfg.min_share, cfg.subch_act_limit, cfg.chan_act_limit
  ))
  else $error("MIN_SHARE of the active set does not fit the subchannel or channel limit");

  a_bound_serves :
  assert property (@(posedge clk) disable iff (!rst_n) bound_serves(
      cfg.starve_bound, cfg.rd_rate, cfg.wr_rate
  ))
  else $error("STARVE_BOUND of the active set is shorter than the caps can serve");

  a_budget_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cfg.budget_max != '0 && cfg.budget_min <= cfg.budget_max &&
                   cfg.safe_budget >= cfg.budget_min && cfg.safe_budget <= cfg.budget_max)
  else $error("SAFE_BUDGET, BUDGET_MIN and BUDGET_MAX of the active set out of order");

  a_credit_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
                   int'(cfg.credit_depth) >= 4 * int'(cfg.ew_act) &&
                   int'(cfg.credit_depth) >= 4 * int'(cfg.ew_rd) &&
                   int'(cfg.credit_depth) >= 4 * int'(cfg.ew_wr))
  else $error("credit DEPTH of the active set below one cycle of the heaviest passes");

  a_budget_step :
  assert property (@(posedge clk) disable iff (!rst_n) cfg.budget_step != '0)
  else $error("BUDGET_STEP of the active set is 0");

  a_pool_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cfg.pool_step != '0 && cfg.pool_max_borrow != '0 &&
                   cfg.pool_floor <= cfg.pwr_limit && int'(cfg.pool_round) >= 8 &&
                   int'(cfg.pool_lease) >= int'(cfg.pool_round))
  else $error("pool fields of the active set break their rules");

  // Every tenant limit within 1 to 4C, and within the channel limit under the static budget
  function automatic logic tenant_limits_fit(
      input logic [NUM_MODES-1:0] mode, input logic [BUCKET_LEN_W-1:0] bucket_len,
      input logic [DIST_W-1:0] tfaw, input logic [ACT_LIMIT_W-1:0] chan,
      input logic [NUM_TENANTS-1:0][ACT_LIMIT_W-1:0] limit);
    int window;
    int ceiling;
    window  = 16 * int'(bucket_len);
    ceiling = 4 * ((8 * window + int'(tfaw) - 1) / ((tfaw == '0) ? 1 : int'(tfaw)));
    if (ceiling > window) ceiling = window;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (limit[t] == '0 || int'(limit[t]) > 4 * ceiling) return 1'b0;
      if (mode[MODE_BUDGET] && limit[t] > chan) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_tenant_limits :
  assert property (@(posedge clk) disable iff (!rst_n) tenant_limits_fit(
      cfg.mode, cfg.bucket_len, cfg.tfaw, cfg.chan_act_limit, cfg.tenant_act_limit
  ))
  else $error("a TENANT_ACT_LIMIT of the active set breaks its rule");

  // RH_HOT below RAAMMT, unless RAAMMT is 1
  a_rh_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cfg.rh_hot != '0 && cfg.rh_gap != '0 && cfg.rh_burst != '0 &&
                   (cfg.rh_hot < cfg.raammt || cfg.rh_hot == RAA_W'(1)))
  else $error("RH_HOT, RH_GAP or RH_BURST of the active set breaks its rule");

  a_commit_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pending |-> (pending_age_q < AGE_W'(SANITIZE_MAX + int'(cfg.bucket_len))))
  else $error("commit pending for more than 64 + BUCKET_LEN cycles");

endmodule
