// Budget pooling over the sideband ring: token decisions, visits, leases, the master and rejoin.
module tq_pool
  import tq_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
           tq_cfg_if.unit               cfg_if,
           tq_pool_if.pool              pool_if,
    input  logic                        ring_valid_i,
    input  logic           [FLIT_W-1:0] ring_data_i,
    output logic                        ring_valid_o,
    output logic           [FLIT_W-1:0] ring_data_o
);

  localparam int unsigned THRESH_W = IDLE_W + 2;  // signed idle count less a threshold
  localparam logic [IDLE_W-1:0] IDLE_MAX = '1;
  localparam logic signed [ELIMIT_W-1:0] LIMIT_MAX = ELIMIT_W'(2 ** MW_W - 1);

  // STATE
  logic [ POOL_W-1:0] borrowed_q;  // B
  logic [ LENT_W-1:0] lent_q;  // Lt
  logic [ LENT_W-1:0] claim_q;  // C, never above Lt
  logic [EPOCH_W-1:0] epoch_q;
  logic [ IDLE_W-1:0] idle_q;  // Q
  logic               rejoin_q;
  logic               first_dropped_q;  // the first token after reset was dropped
  logic               issued_q;  // issued a token since it became the active master
  logic               lease_seen_q;  // Q reached POOL_LEASE since it was cleared
  logic               restore_seen_q;  // Q reached POOL_LEASE + POOL_ROUND since it was cleared
  logic               enable_q;
  logic               master_q;

  // VISIT RESULTS
  logic               visit_write;
  logic [ POOL_W-1:0] borrowed_next;
  logic [ LENT_W-1:0] lent_next;
  logic [ LENT_W-1:0] claim_next;
  logic [ POOL_W-1:0] free_next;
  logic [ POOL_W-1:0] recall_next;
  logic               lend;
  logic               borrow;
  logic               recall_raised;
  // The carries are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   POOL_W:0] free_sum;
  logic [   POOL_W:0] recall_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  // CONFIGURATION
  logic               enable;
  logic               master;
  logic               drain;
  logic               enable_rise;
  logic               master_rise;

  assign enable      = cfg_if.cfg.pool_enable;
  assign master      = enable && cfg_if.cfg.pool_master;
  assign drain       = !enable && (borrowed_q != '0 || lent_q != '0);
  assign enable_rise = enable && !enable_q;
  assign master_rise = master && !master_q;

  // IDLE THRESHOLDS
  logic signed [THRESH_W-1:0] idle;
  logic signed [THRESH_W-1:0] lease;
  logic signed [THRESH_W-1:0] round;
  logic                       past_lease;
  logic                       past_restore;
  logic                       past_regen;

  assign idle         = THRESH_W'(idle_q);
  assign lease        = THRESH_W'(cfg_if.cfg.pool_lease);
  assign round        = THRESH_W'(cfg_if.cfg.pool_round);
  assign past_lease   = idle - lease >= 0;
  assign past_restore = idle - lease - round >= 0;
  assign past_regen   = idle - lease - round - round >= 0;

  // RING INPUT
  // A flit that arrives in reset is dropped, because the register clears.
  logic              in_valid_q;
  logic [FLIT_W-1:0] in_flit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_flit_q  <= '0;
    end else begin
      in_valid_q <= ring_valid_i;
      in_flit_q  <= ring_data_i;
    end
  end

  // TOKEN DECISION
  logic [FLIT_TYPE_W-1:0] kind_in;
  logic [    EPOCH_W-1:0] epoch_in;
  logic                   is_token;
  logic                   is_other;
  logic                   visiting;
  logic                   master_drop;
  logic                   rejoin_drop;
  logic                   rejoin_token;  // second token after reset
  logic                   passed;  // past the master and rejoin rules
  logic                   busy_drop;
  logic                   take;
  logic                   dropped;
  logic                   issue;

  assign {kind_in, epoch_in} = in_flit_q[FLIT_W-1-:FLIT_TYPE_W+EPOCH_W];
  assign is_token            = in_valid_q && kind_in == FLIT_TOKEN;
  assign is_other            = in_valid_q && kind_in != FLIT_TOKEN;
  assign master_drop         = is_token && master && !(issued_q && epoch_in == epoch_q);
  assign rejoin_drop         = is_token && !master && rejoin_q && !first_dropped_q;
  assign rejoin_token        = is_token && !master && rejoin_q && first_dropped_q;
  assign passed              = is_token && !master_drop && !rejoin_drop;
  assign busy_drop           = passed && visiting;
  assign take                = passed && !visiting && (enable || drain);
  assign dropped             = master_drop || rejoin_drop || busy_drop;

  // A master that has just become active waits its full idle time first.
  assign issue               = master && !master_rise && past_regen && !in_valid_q;

  // IDLE COUNTER AND LEASE
  logic idle_clear;
  logic participating;
  logic expiry;
  logic restore;

  // An instance in drain keeps its lease running from its last token when it is enabled again.
  assign idle_clear    = take || issue || rejoin_drop || master_rise ||
                         (enable_rise && borrowed_q == '0 && lent_q == '0);
  assign participating = (enable || drain) && !rejoin_q;
  assign expiry        = participating && past_lease && !lease_seen_q;
  assign restore       = participating && past_restore && !restore_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n || idle_clear) begin
      idle_q         <= '0;
      lease_seen_q   <= 1'b0;
      restore_seen_q <= 1'b0;
    end else begin
      if (idle_q != IDLE_MAX) idle_q <= idle_q + 1'b1;
      lease_seen_q   <= lease_seen_q || past_lease;
      restore_seen_q <= restore_seen_q || past_restore;
    end
  end

  // The edge flops reset to 1, so a configuration that is already set when a reset of the unit
  // alone ends is no commit that set POOL_CTRL.ENABLE.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b1;
      master_q <= 1'b1;
    end else begin
      enable_q <= enable;
      master_q <= master;
    end
  end

  // REJOIN, EPOCH AND MASTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rejoin_q        <= 1'b1;
      first_dropped_q <= 1'b0;
      issued_q        <= 1'b0;
      epoch_q         <= '0;
    end else begin
      if (rejoin_token || past_regen || issue) rejoin_q <= 1'b0;
      if (rejoin_drop) first_dropped_q <= 1'b1;
      issued_q <= master && (issued_q || issue);
      if (issue) epoch_q <= epoch_q + 1'b1;
      else if (take) epoch_q <= epoch_in;
    end
  end

  // PIPELINE
  token_t              new_token;
  logic                stage1_valid_q;
  logic                stage1_visit_q;
  token_t              stage1_flit_q;
  logic                stage2_valid_q;
  token_t              stage2_flit_q;
  logic                out_valid_q;
  logic   [FLIT_W-1:0] out_flit_q;
  token_t              visited_token;

  assign visiting  = stage1_visit_q || visit_write;
  assign new_token = '{kind: FLIT_TOKEN, epoch: epoch_q + 1'b1, free: '0, recall: '0};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
      stage1_visit_q <= 1'b0;
      stage1_flit_q  <= '0;
      stage2_valid_q <= 1'b0;
      stage2_flit_q  <= '0;
      out_valid_q    <= 1'b0;
      out_flit_q     <= '0;
    end else begin
      stage1_valid_q <= (in_valid_q && !dropped) || issue;
      stage1_visit_q <= take || issue;
      stage1_flit_q  <= issue ? new_token : in_flit_q;
      stage2_valid_q <= stage1_valid_q;
      stage2_flit_q  <= stage1_flit_q;
      out_valid_q    <= stage2_valid_q;
      out_flit_q     <= visit_write ? visited_token : stage2_flit_q;
    end
  end

  assign ring_valid_o = out_valid_q && rst_n;
  assign ring_data_o  = out_flit_q & {FLIT_W{rst_n}};

  // VISIT
  // A visit reads the loan in its first cycle and writes it in its second. A master rise in the
  // first cycle feeds the visit no loan, and a rise in either cycle drops the loan at the write,
  // so what the visit borrows leaves the ring.
  logic              master_rise_q;
  logic              visit_drop;
  logic [POOL_W-1:0] visit_borrowed;

  always_ff @(posedge clk) begin
    if (!rst_n) master_rise_q <= 1'b0;
    else master_rise_q <= master_rise;
  end

  assign visit_borrowed = master_rise ? '0 : borrowed_q;
  assign visit_drop     = master_rise || master_rise_q;

  tq_pool_visit u_visit (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (stage1_visit_q),
      .enable       (enable),
      .pwr_limit    (cfg_if.cfg.pwr_limit),
      .floor        (cfg_if.cfg.pool_floor),
      .margin       (cfg_if.cfg.pool_margin),
      .step         (cfg_if.cfg.pool_step),
      .max_borrow   (cfg_if.cfg.pool_max_borrow),
      .meas_mw      (pool_if.meas_mw),
      .meas_valid   (pool_if.meas_valid),
      .bound        (pool_if.bound),
      .borrowed     (visit_borrowed),
      .lent         (lent_q),
      .claim        (claim_q),
      .free         (stage1_flit_q.free),
      .recall       (stage1_flit_q.recall),
      .write        (visit_write),
      .borrowed_next(borrowed_next),
      .lent_next    (lent_next),
      .claim_next   (claim_next),
      .free_next    (free_next),
      .recall_next  (recall_next),
      .free_sum     (free_sum),
      .recall_sum   (recall_sum),
      .lend         (lend),
      .borrow       (borrow),
      .recall_raised(recall_raised)
  );

  assign visited_token = '{
          kind: stage2_flit_q.kind,
          epoch: stage2_flit_q.epoch,
          free: free_next,
          recall: recall_next
      };

  // LOAN STATE
  // A visit holds the state from its first cycle to its write, and Q is far below POOL_LEASE
  // in that time, so the write never meets an expiry or a restore.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      borrowed_q <= '0;
      lent_q     <= '0;
      claim_q    <= '0;
    end else if (visit_write) begin
      // A new master's lease starts again, so it drops its loan at once.
      borrowed_q <= visit_drop ? '0 : borrowed_next;
      lent_q     <= lent_next;
      claim_q    <= claim_next;
    end else begin
      if (expiry || master_rise) borrowed_q <= '0;
      if (restore) begin
        lent_q  <= '0;
        claim_q <= '0;
      end
    end
  end

  // EFFECTIVE LIMIT
  logic signed [ELIMIT_W-1:0] floor_limit;
  logic signed [ELIMIT_W-1:0] limit;
  logic        [    MW_W-1:0] limit_clip;

  always_comb begin
    floor_limit = ELIMIT_W'((cfg_if.cfg.pool_floor < cfg_if.cfg.pwr_limit) ?
                            cfg_if.cfg.pool_floor : cfg_if.cfg.pwr_limit);
    if (rejoin_q) limit = floor_limit;
    else limit = ELIMIT_W'(cfg_if.cfg.pwr_limit) + ELIMIT_W'(borrowed_q) - ELIMIT_W'(lent_q);
    if (limit < 0) limit_clip = '0;
    else if (limit > LIMIT_MAX) limit_clip = '1;
    else limit_clip = limit[MW_W-1:0];
  end

  // LOOP OUTPUTS
  // The limit, in_use and rejoin all show the state of the cycle before, so the loop sees them
  // change together.
  logic [MW_W-1:0] limit_q;
  logic            in_use_q;
  logic            rejoin_out_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_q      <= floor_limit[MW_W-1:0];
      in_use_q     <= 1'b1;
      rejoin_out_q <= 1'b1;
    end else begin
      limit_q      <= limit_clip;
      in_use_q     <= rejoin_q || enable || drain;
      rejoin_out_q <= rejoin_q;
    end
  end

  assign pool_if.limit  = limit_q;
  assign pool_if.in_use = in_use_q;
  assign pool_if.rejoin = rejoin_out_q;

  // EVENTS AND STATE
  pool_event_t events;
  pool_state_t state;
  pool_event_t events_q;
  pool_state_t state_q;

  always_comb begin
    events                 = '0;
    events.token           = is_token;
    events.dropped         = dropped;
    events.unknown         = is_other;
    events.lend            = lend;
    events.borrow          = borrow;
    events.recall          = recall_raised;
    events.expiry          = expiry && borrowed_q != '0;
    events.issue           = issue;
    events.expiry_borrowed = borrowed_q;
    events.issue_epoch     = new_token.epoch;
  end

  always_comb begin
    state          = '0;
    state.borrowed = borrowed_q;
    state.lent     = lent_q;
    state.claim    = (claim_q > LENT_W'(POOL_MAX)) ? POOL_MAX : claim_q[POOL_W-1:0];
    state.limit    = limit;
    state.epoch    = epoch_q;
    state.rejoin   = rejoin_q;
    state.drain    = drain;
  end

  // BOUNDARY REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) events_q <= '0;
    else events_q <= events;
  end

  // The state record loads in reset as well, so it always shows exactly the cycle before.
  always_ff @(posedge clk) state_q <= state;

  assign pool_if.events = events_q;
  assign pool_if.state  = state_q;

endmodule
