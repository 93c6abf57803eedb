// Formal harness of tq_ref_guard with free issue-bus traffic, temperatures and commits.
module tq_formal_ref
  import tq_pkg::*;
  import tq_csr_pkg::CFG_RESET;
#(
    parameter int unsigned PROOF     = 0,  // 0 refresh debt and urgent, 1 RAA counts and flags
    parameter int unsigned RAA_SUBCH = 0,  // rank whose RAA counts and flags are proved
    parameter int unsigned RAA_RANK  = 0
) (
    input logic clk,
    input logic rst_n,

    // Free issue bus and stalls
    input logic       [NUM_SUBCH-1:0][ NUM_PASS-1:0]             lane_valid,
    input cmd_class_e [NUM_SUBCH-1:0][ NUM_PASS-1:0]             lane_cls,
    input logic       [NUM_SUBCH-1:0][ NUM_PASS-1:0][RANK_W-1:0] lane_rank,
    input logic       [NUM_SUBCH-1:0][ NUM_PASS-1:0][  BG_W-1:0] lane_bg,
    input logic       [NUM_SUBCH-1:0][ NUM_PASS-1:0][  BA_W-1:0] lane_ba,
    input logic       [NUM_SUBCH-1:0][NUM_RANKS-1:0]             stalled,

    // Free temperature, which halves the refresh interval when hot
    input logic [NUM_DIMMS-1:0]             temp_lost,
    input logic [NUM_DIMMS-1:0][TEMP_W-1:0] temp_raw,

    // Free hot level of the steering unit
    input logic [RAA_W-1:0] hot_level,

    // Free timebase and commits
    input logic bucket_end,
    input logic window_end,
    input logic period_end,
    input logic commit_request,
    input cfg_t commit_value
);

  // UNIT
  tq_cfg_if cfg_if ();
  tq_issue_if issue_if ();
  tq_telem_if telem_if ();
  tq_ref_if ref_if ();
  tq_rh_if rh_if ();

  tq_formal_cfg u_cfg (
      .clk           (clk),
      .rst_n         (rst_n),
      .bucket_end    (bucket_end),
      .window_end    (window_end),
      .period_end    (period_end),
      .commit_request(commit_request),
      .commit_value  (commit_value),
      .started       (),
      .bucket_age    (),
      .cfg_if        (cfg_if)
  );

  tq_formal_issue u_issue (
      .lane_valid (lane_valid),
      .lane_act   ('0),
      .lane_other (lane_cls),
      .lane_rank  (lane_rank),
      .lane_bg    (lane_bg),
      .lane_ba    (lane_ba),
      .lane_slot  ('0),
      .lane_forced('0),
      .lane_tenant('0),
      .stalled    (stalled),
      .hot_pass   ('0),
      .issue_if   (issue_if)
  );

  always_comb begin
    telem_if.pwr_valid  = 1'b0;
    telem_if.pwr_mw     = '0;
    telem_if.pwr_src    = SRC_TELEM;
    telem_if.src_switch = 1'b0;
    telem_if.temp_valid = '0;
    telem_if.temp       = '0;
    telem_if.temp_raw   = temp_raw;
    telem_if.temp_lost  = temp_lost;
    telem_if.pt_reject  = '0;
    telem_if.tt_reject  = '0;
    telem_if.fallback   = 1'b0;

    rh_if.permit    = '0;
    rh_if.hot_level = hot_level;
    rh_if.in_force  = 1'b0;
    rh_if.gap       = '0;
    rh_if.dropped   = '0;
  end

  tq_ref_guard u_guard (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg_if  (cfg_if),
      .issue_if(issue_if),
      .telem_if(telem_if),
      .rh_if   (rh_if),
      .ref_if  (ref_if)
  );

  // REFRESH DEBT
  // Counted apart from the guard. A tick every interval adds one, an REFab pays one, and so does
  // the REFsb that completes the set of four bank addresses.
  localparam int unsigned DEBT_W = 5;
  localparam int unsigned SUM_W = DEBT_W + 2;
  localparam logic signed [SUM_W-1:0] DEBT_MAX = 15;
  localparam logic signed [DEBT_W-1:0] DEBT_RESET = 4;  // POSTPONE reset value

  logic signed [SUM_W-1:0] debt_floor;

  assign debt_floor = -$signed(SUM_W'(cfg_if.cfg.pullin_limit));

  logic [NUM_DIMMS-1:0][  TREFI_W-1:0]                   interval;

  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][BANKS_PER_BG-1:0] bank_set;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][     TREFI_W-1:0] timer;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                   in_sr;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][      DEBT_W-1:0] debt;  // signed

  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][BANKS_PER_BG-1:0] bank_set_next;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][     TREFI_W-1:0] timer_next;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                   in_sr_next;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][      DEBT_W-1:0] debt_next;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0]                   paid;

  always_comb begin
    for (int d = 0; d < NUM_DIMMS; d++) begin
      interval[d] = (temp_lost[d] || $signed(temp_raw[d]) > $signed(cfg_if.cfg.temp_high)) ?
          cfg_if.cfg.trefi >> 1 : cfg_if.cfg.trefi;
    end

    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        int                      pay;
        logic                    tick;
        logic                    entered;
        logic signed [SUM_W-1:0] owed;
        logic signed [SUM_W-1:0] raw;

        pay                 = 0;
        entered             = 1'b0;
        bank_set_next[s][r] = bank_set[s][r];
        in_sr_next[s][r]    = in_sr[s][r];
        for (int l = 0; l < NUM_PASS; l++) begin
          if (lane_valid[s][l] && lane_rank[s][l] == RANK_W'(r)) begin
            if (lane_cls[s][l] == CLS_REF_AB) begin
              pay++;
              bank_set_next[s][r] = '0;
            end else if (lane_cls[s][l] == CLS_REF_SB) begin
              bank_set_next[s][r][lane_ba[s][l]] = 1'b1;
              if (bank_set_next[s][r] == '1) begin
                pay++;
                bank_set_next[s][r] = '0;
              end
            end
            if (lane_cls[s][l] == CLS_SRE) begin
              in_sr_next[s][r] = 1'b1;
              entered          = 1'b1;
            end
            if (lane_cls[s][l] == CLS_EXIT) in_sr_next[s][r] = 1'b0;
          end
        end
        paid[s][r] = pay != 0;

        tick = !in_sr[s][r] && 32'(timer[s][r]) + 1 >= 32'(interval[r/RANKS_PER_DIMM]);
        timer_next[s][r] = (in_sr[s][r] || entered || tick) ? '0 : timer[s][r] + 1'b1;

        owed = SUM_W'($signed(debt[s][r]));
        raw = owed + SUM_W'(tick) - SUM_W'(pay);
        if (raw > DEBT_MAX) debt_next[s][r] = DEBT_W'(DEBT_MAX);
        else if (raw < debt_floor && pay > int'(tick))
          debt_next[s][r] = (owed < debt_floor) ? debt[s][r] : DEBT_W'(debt_floor);
        else debt_next[s][r] = DEBT_W'(raw);
      end
    end
  end

  // RAA COUNTS
  // Counted apart from the guard. A bank takes one update per cycle, the highest in the table.
  localparam logic [RAA_W-1:0] COUNT_RESET = CFG_RESET.raammt;
  localparam logic [RAA_W-1:0] COUNT_MAX = '1;

  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0][RAA_W-1:0] raa;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0][RAA_W-1:0] raa_next;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0]            activated;

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          logic rfm;
          logic refreshed;
          activated[s][r][b] = 1'b0;
          rfm                = 1'b0;
          refreshed          = 1'b0;
          for (int l = 0; l < NUM_PASS; l++) begin
            if (lane_valid[s][l] && lane_rank[s][l] == RANK_W'(r)) begin
              if (lane_cls[s][l] == CLS_ACT && {lane_bg[s][l], lane_ba[s][l]} == BANK_W'(b))
                activated[s][r][b] = 1'b1;
              if (lane_cls[s][l] == CLS_RFM_AB ||
                  (lane_cls[s][l] == CLS_RFM_SB && lane_ba[s][l] == BA_W'(b % BANKS_PER_BG)))
                rfm = 1'b1;
              if (lane_cls[s][l] == CLS_REF_AB ||
                  (lane_cls[s][l] == CLS_REF_SB && lane_ba[s][l] == BA_W'(b % BANKS_PER_BG)))
                refreshed = 1'b1;
            end
          end

          if (activated[s][r][b])
            raa_next[s][r][b] = (raa[s][r][b] == COUNT_MAX) ? COUNT_MAX : raa[s][r][b] + 1'b1;
          else if (rfm)
            raa_next[s][r][b] = (raa[s][r][b] > cfg_if.cfg.raaimt) ?
                raa[s][r][b] - cfg_if.cfg.raaimt : '0;
          else if (refreshed)
            raa_next[s][r][b] = (raa[s][r][b] > cfg_if.cfg.raa_ref_dec) ?
                raa[s][r][b] - cfg_if.cfg.raa_ref_dec : '0;
          else raa_next[s][r][b] = raa[s][r][b];
        end
      end
    end
  end

  // HISTORY
  // POSTPONE of the two cycles before, since urgent is decided on the value a cycle earlier and a
  // commit that raises it may end urgent with no payment. The RAA flags are formed from the count
  // and the thresholds of the cycle before.
  logic                                  was_running;
  logic [  NUM_SUBCH-1:0][NUM_RANKS-1:0] urgent_before;
  logic [  NUM_SUBCH-1:0][NUM_RANKS-1:0] paid_before;
  logic [REF_LIMIT_W-1:0]                postpone_before;
  logic [REF_LIMIT_W-1:0]                postpone_twice;

  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0][RAA_W-1:0] raa_before;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0]            activated_before;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0]            block_before;
  logic [RAA_W-1:0]                                              raaimt_before;
  logic [RAA_W-1:0]                                              raammt_before;
  logic [RAA_W-1:0]                                              hot_level_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      was_running   <= 1'b0;
      bank_set      <= '0;
      timer         <= '0;
      in_sr         <= '0;
      debt          <= {(NUM_SUBCH * NUM_RANKS) {DEBT_RESET}};
      urgent_before <= '0;
      paid_before   <= '0;
      raa           <= {(NUM_SUBCH * NUM_RANKS * NUM_BANKS) {COUNT_RESET}};
    end else begin
      was_running   <= 1'b1;
      bank_set      <= bank_set_next;
      timer         <= timer_next;
      in_sr         <= in_sr_next;
      debt          <= debt_next;
      urgent_before <= ref_if.urgent;
      paid_before   <= paid;
      raa           <= raa_next;
    end
    postpone_before  <= cfg_if.cfg.postpone_limit;
    postpone_twice   <= postpone_before;
    raa_before       <= raa;
    activated_before <= activated;
    block_before     <= ref_if.act_block;
    raaimt_before    <= cfg_if.cfg.raaimt;
    raammt_before    <= cfg_if.cfg.raammt;
    hot_level_before <= hot_level;
  end

  function automatic logic [NUM_BANKS-1:0] at_level(input logic [NUM_BANKS-1:0][RAA_W-1:0] counts,
                                                    input logic [RAA_W-1:0] level);
    for (int b = 0; b < NUM_BANKS; b++) at_level[b] = counts[b] >= level;
  endfunction

  function automatic logic [BANK_W-1:0] lowest_bank(input logic [NUM_BANKS-1:0] banks);
    lowest_bank = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (banks[b]) lowest_bank = BANK_W'(b);
    end
  endfunction

  // PROPERTIES
  localparam int unsigned PROOF_DEBT = 0;
  localparam int unsigned PROOF_RAA = 1;

  if (RAA_SUBCH >= NUM_SUBCH || RAA_RANK >= NUM_RANKS) begin : g_no_rank
    $error("RAA_SUBCH %0d RAA_RANK %0d names no rank of this build", RAA_SUBCH, RAA_RANK);
  end

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      if (PROOF == PROOF_DEBT) begin : g_debt
        always_comb begin
          if (rst_n) begin
            // debt counted as the notes describe
            assert (u_guard.debt[s][r] == debt[s][r]);

            // urgent at or above the POSTPONE in force when the debt was formed
            if ($signed(SUM_W'($signed(debt[s][r]))) >= $signed(SUM_W'(postpone_before)))
              assert (ref_if.urgent[s][r]);

            // reads and writes exempt exactly while urgent
            assert (ref_if.col_exempt[s][r] == ref_if.urgent[s][r]);

            // urgent ends only with a refresh payment or a raised POSTPONE
            if (was_running && urgent_before[s][r] && !paid_before[s][r] &&
                postpone_before <= postpone_twice)
              assert (ref_if.urgent[s][r]);

            // timer, self-refresh and same-bank set, lemmas for the induction
            assert (u_guard.g_subch[s].g_rank[r].u_rank.timer == timer[s][r]);
            assert (u_guard.g_subch[s].g_rank[r].u_rank.in_sr == in_sr[s][r]);
            assert (u_guard.g_subch[s].g_rank[r].u_rank.set_seen == bank_set[s][r]);
          end
        end
      end

      // One rank per task. The solver took about 28 CPU seconds on one rank and about 290 on
      // all four at once.
      if (PROOF == PROOF_RAA && s == RAA_SUBCH && r == RAA_RANK) begin : g_raa
        always_comb begin
          if (rst_n) begin
            // counts as the notes describe, a lemma too
            assert (u_guard.raa_count[s][r] == raa[s][r]);

            // RAA flags one cycle late, and the reset flags in the first cycle
            if (was_running) begin
              logic [NUM_BANKS-1:0] rise;
              rise = ref_if.act_block[s][r] & ~block_before[s][r];
              assert (ref_if.act_block[s][r] == at_level(raa_before[s][r], raammt_before));
              assert (ref_if.rfm_req[s][r] == |at_level(raa_before[s][r], raaimt_before));
              assert (ref_if.hot[s][r] == at_level(raa_before[s][r], hot_level_before));
              assert (ref_if.mmt_reach[s][r] == (rise != '0));
              assert (ref_if.mmt_bank[s][r] == lowest_bank(rise));
            end else begin
              assert (ref_if.act_block[s][r] == {NUM_BANKS{COUNT_RESET >= CFG_RESET.raammt}});
              assert (ref_if.rfm_req[s][r] == (COUNT_RESET >= CFG_RESET.raaimt));
              assert (ref_if.hot[s][r] == {NUM_BANKS{COUNT_RESET >= CFG_RESET.rh_hot}});
              assert (!ref_if.mmt_reach[s][r] && ref_if.mmt_bank[s][r] == '0);
            end

            // An activate that the block lets through finds its bank below the RAAMMT behind
            // the block. Scheduler rule 6 is taken in the condition, not assumed, so the other
            // properties still hold for any traffic. After an activate to the bank in the cycle
            // before, the flag has not seen that activate yet.
            for (int l = 0; l < NUM_PASS; l++) begin
              logic [BANK_W-1:0] bank;
              bank = {lane_bg[s][l], lane_ba[s][l]};
              if (was_running && lane_valid[s][l] && lane_cls[s][l] == CLS_ACT &&
                  lane_rank[s][l] == RANK_W'(r) && !ref_if.act_block[s][r][bank] &&
                  !activated_before[s][r][bank])
                assert (raa[s][r][bank] < raammt_before);
            end
          end
        end
      end
    end
  end

endmodule
