// Row-hammer steering: settings in force, refill timer and one hot-activate token bucket per rank.
module tq_rh_steer
  import tq_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          tq_cfg_if.unit   cfg_if,
          tq_issue_if.unit issue_if,
          tq_rh_if.steer   rh_if
);

  localparam logic [RAA_W-1:0] RESET_HOT = tq_csr_pkg::CFG_RESET.rh_hot;
  localparam logic [RH_GAP_W-1:0] RESET_GAP = tq_csr_pkg::CFG_RESET.rh_gap;
  localparam logic [RH_GAP_W-1:0] GAP_ONE = RH_GAP_W'(1);

  typedef logic signed [RH_TOKEN_W-1:0] token_t;

  // REQUESTED SETTINGS
  logic                mode_req;
  logic [   RAA_W-1:0] hot_req;
  logic [RH_GAP_W-1:0] gap_req;
  logic                bucket_end;

  assign mode_req   = cfg_if.cfg.mode[MODE_RH_STEER];
  assign hot_req    = cfg_if.cfg.rh_hot;
  assign gap_req    = cfg_if.cfg.rh_gap;
  assign bucket_end = cfg_if.bucket_end;

  // SETTINGS IN FORCE
  logic                in_force_q;
  logic [   RAA_W-1:0] hot_q;
  logic [RH_GAP_W-1:0] gap_q;
  logic                in_force_next;
  logic [   RAA_W-1:0] hot_next;
  logic [RH_GAP_W-1:0] gap_next;
  logic                release_pending;
  logic [   RAA_W-1:0] hot_lower;
  logic [RH_GAP_W-1:0] gap_half;
  logic [RH_GAP_W-1:0] gap_toward;

  always_comb begin
    release_pending = in_force_q && (!mode_req || hot_req > hot_q);
    hot_lower       = (hot_req < hot_q) ? hot_req : hot_q;
    gap_half        = (gap_q > GAP_ONE) ? gap_q >> 1 : GAP_ONE;
    gap_toward      = (gap_req > gap_half) ? gap_req : gap_half;

    if (!in_force_q) begin
      in_force_next = mode_req;
      hot_next      = hot_req;
      gap_next      = gap_req;
    end else if (release_pending && gap_q == GAP_ONE) begin
      in_force_next = mode_req;
      hot_next      = hot_req;
      gap_next      = gap_q;
    end else if (release_pending) begin
      in_force_next = 1'b1;
      hot_next      = hot_lower;
      gap_next      = bucket_end ? gap_half : gap_q;
    end else begin
      in_force_next = 1'b1;
      hot_next      = hot_lower;
      if (gap_req >= gap_q) gap_next = gap_req;
      else gap_next = bucket_end ? gap_toward : gap_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_force_q <= 1'b0;
      hot_q      <= RESET_HOT;
      gap_q      <= RESET_GAP;
    end else begin
      in_force_q <= in_force_next;
      hot_q      <= hot_next;
      gap_q      <= gap_next;
    end
  end

  // REFILL TIMER
  logic [RH_GAP_W-1:0] count_q;
  logic [  RH_GAP_W:0] count_up;
  logic                refill;

  assign count_up = {1'b0, count_q} + 1'b1;
  assign refill   = count_up >= {1'b0, gap_q};

  always_ff @(posedge clk) begin
    if (!rst_n || refill) count_q <= '0;
    else count_q <= count_up[RH_GAP_W-1:0];
  end

  // BUCKET OUTCOMES
  // Both outcomes of every rank are formed from registered state and the settings, so the issue
  // bus only selects between them. It is on the decision-to-permit loop.
  token_t burst;
  token_t floor;
  token_t [NUM_SUBCH-1:0][NUM_RANKS-1:0] tokens_q;
  token_t [NUM_SUBCH-1:0][NUM_RANKS-1:0] tokens_idle;
  token_t [NUM_SUBCH-1:0][NUM_RANKS-1:0] tokens_charged;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] below_floor;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] permit_idle;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] permit_charged;

  assign burst = token_t'({1'b0, cfg_if.cfg.rh_burst});
  assign floor = in_force_q ? -burst : '0;

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        token_t kept;
        token_t spent;
        token_t idle;
        token_t charged;
        kept    = tokens_q[s][r] + token_t'(refill);
        spent   = kept - token_t'(1);
        idle    = (kept < burst) ? kept : burst;
        charged = (spent < burst) ? spent : burst;
        below_floor[s][r] = spent < floor;
        if (below_floor[s][r]) charged = idle;
        tokens_idle[s][r]    = idle;
        tokens_charged[s][r] = charged;
        permit_idle[s][r]    = !in_force_next || idle > 0;
        permit_charged[s][r] = !in_force_next || charged > 0;
      end
    end
  end

  // BUCKETS, PERMITS AND DROPPED CHARGES
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] permit_q;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] dropped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tokens_q  <= '0;
      permit_q  <= '1;
      dropped_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (issue_if.hot_pass[s][r]) begin
            tokens_q[s][r] <= tokens_charged[s][r];
            permit_q[s][r] <= permit_charged[s][r];
          end else begin
            tokens_q[s][r] <= tokens_idle[s][r];
            permit_q[s][r] <= permit_idle[s][r];
          end
        end
      end
      dropped_q <= issue_if.hot_pass & below_floor & {(NUM_SUBCH * NUM_RANKS) {in_force_q}};
    end
  end

  assign rh_if.permit    = permit_q;
  assign rh_if.hot_level = hot_q;
  assign rh_if.in_force  = in_force_q;
  assign rh_if.gap       = gap_q;
  assign rh_if.dropped   = dropped_q;

endmodule
