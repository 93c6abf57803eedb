// Channel energy credit of the power cap: charged by every pass, refilled by the loop's budget.
module tq_energy_credit
  import tq_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          tq_cfg_if.unit       cfg_if,
          tq_issue_if.unit     issue_if,
          tq_ecredit_if.credit ecredit_if
);

  localparam int unsigned CHARGE_W = WEIGHT_W + 2;  // four lanes
  localparam int unsigned SUM_W = ECREDIT_W + 2;  // update before the cap and the floor
  localparam int unsigned COUNT_W = $clog2(NUM_SUBCH * NUM_CAND + 1);

  localparam logic signed [SUM_W-1:0] FLOOR = -(SUM_W'(1) << (ECREDIT_W - 1));
  localparam int unsigned BANK_SHIFT = 8;  // the credit banks 256 cycles of its refill
  localparam int unsigned STORE_W = EREFILL_W + BANK_SHIFT;
  localparam logic [STORE_W-1:0] STORE_MAX = (STORE_W'(1) << (ECREDIT_W - 1)) - 1;

  // CHARGES, ONE CYCLE LATE
  // The weights are those of the energy estimator's command part. Only the weight select of each
  // lane follows the issue bus, to keep the decision loop short. The four weights are added after
  // their flops, in the time the later refill port leaves.
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][WEIGHT_W-1:0] lane_weight;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][WEIGHT_W-1:0] weight_q;
  logic [ CHARGE_W-1:0]                             charge_pj;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      for (int unsigned l = 0; l < NUM_PASS; l++) begin
        lane_weight[s][l] = command_weight(issue_if.lane[s][l].cls, cfg_if.cfg.ew_act,
                                           cfg_if.cfg.ew_rd, cfg_if.cfg.ew_wr,
                                           cfg_if.cfg.ew_ref_ab, cfg_if.cfg.ew_ref_sb);
        if (!issue_if.lane[s][l].valid) lane_weight[s][l] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) weight_q <= '0;
    else weight_q <= lane_weight;
  end

  always_comb begin
    charge_pj = '0;
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      for (int unsigned l = 0; l < NUM_PASS; l++) charge_pj += CHARGE_W'(weight_q[s][l]);
    end
  end

  // CAP
  // The cap is the larger of the depth and 256 cycles of the refill. Traffic that falls below the
  // budget for part of a period then banks the refill and spends it later in the period, where a
  // cap of a few cycles dropped it and the period fell short by a varying amount.
  logic        [   STORE_W-1:0] bank;
  logic signed [    SUM_W-1:0] refill;
  logic signed [    SUM_W-1:0] depth_cap;
  logic signed [    SUM_W-1:0] bank_cap;
  logic signed [    SUM_W-1:0] cap;

  assign bank      = {ecredit_if.refill, BANK_SHIFT'(0)};
  assign refill    = SUM_W'(ecredit_if.refill);
  assign depth_cap = SUM_W'({cfg_if.cfg.credit_depth, {EFRAC_W{1'b0}}});
  assign bank_cap  = (bank > STORE_MAX) ? STORE_MAX : bank;
  assign cap       = (bank_cap > depth_cap) ? bank_cap : depth_cap;

  // UPDATE
  // The update and the same sum less the cap are formed side by side, so the cap needs no second
  // carry chain after the first.
  logic signed [ECREDIT_W-1:0] credit_q;
  logic signed [    SUM_W-1:0] charge;
  logic signed [    SUM_W-1:0] next_sum;
  logic signed [    SUM_W-1:0] over_cap;
  logic signed [ECREDIT_W-1:0] credit_next;

  assign charge   = SUM_W'({charge_pj, {EFRAC_W{1'b0}}});
  assign next_sum = SUM_W'(credit_q) + refill - charge;
  assign over_cap = SUM_W'(credit_q) + refill - charge - cap;

  always_comb begin
    if (!ecredit_if.in_force) credit_next = '0;
    else if (!over_cap[SUM_W-1]) credit_next = ECREDIT_W'(cap);
    else if (next_sum < FLOOR) credit_next = ECREDIT_W'(FLOOR);
    else credit_next = ECREDIT_W'(next_sum);
  end

  logic permit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_q <= '0;
      permit_q <= 1'b0;
    end else begin
      credit_q <= credit_next;
      permit_q <= !ecredit_if.in_force || !credit_next[ECREDIT_W-1];
    end
  end

  // WITHHOLD COUNT FOR THE LOOP
  // Only leave-outs that no other throttle refused show that more budget would pass more.
  logic [COUNT_W-1:0] credit_count;
  logic [EHELD_W-1:0] credit_held_q;

  always_comb begin
    credit_count = '0;
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      for (int unsigned c = 0; c < NUM_CAND; c++) begin
        credit_count += COUNT_W'(issue_if.credit_out[s][c] && !issue_if.other_out[s][c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) credit_held_q <= '0;
    else credit_held_q <= credit_count;
  end

  assign ecredit_if.permit      = permit_q;
  assign ecredit_if.level       = credit_q;
  assign ecredit_if.credit_held = credit_held_q;

endmodule
