// Assertions on the decoded candidates of tq_cmd_tap.
module tq_cmd_tap_chk
  import tq_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic  [NUM_SUBCH-1:0][NUM_CAND-1:0]                  sched_valid,
    input logic  [NUM_SUBCH-1:0][NUM_CAND-1:0][       CA_W-1:0] sched_ca0,
    input logic  [NUM_SUBCH-1:0][NUM_CAND-1:0][       CA_W-1:0] sched_ca1,
    input logic  [NUM_SUBCH-1:0][NUM_CAND-1:0][     RANK_W-1:0] sched_cs,
    input logic  [NUM_SUBCH-1:0][NUM_CAND-1:0][     SLOT_W-1:0] sched_slot,
    input logic  [NUM_SUBCH-1:0][NUM_CAND-1:0][REQ_CLASS_W-1:0] sched_class,
    input logic  [NUM_REQ_CLASSES-1:0][TENANT_W-1:0]            tenant_map,  // active configuration
    input cand_t [NUM_SUBCH-1:0][NUM_CAND-1:0]                  cand,
    input logic  [STAMP_W-1:0]                                  now,
    input logic  [NUM_SUBCH-1:0][ALLOW_W-1:0]                   demand_act,
    input logic  [NUM_SUBCH-1:0][NUM_TENANTS-1:0][ALLOW_W-1:0]  demand_tenant
);

  localparam int unsigned OFFER_W = STAMP_W - SLOT_W;
  localparam int unsigned HIST = 2;  // offer to candidate, in cycles

  // FAILURES
  // The count lets a testbench fold checker failures into its own result.
  int unsigned failures;

  function automatic void fail(string what);
    failures++;
    $error("tq_cmd_tap_chk: %s", what);
  endfunction

  // OFFER HISTORY
  // Entry 0 holds the offer of the previous cycle and entry 1 the one before it.
  logic [HIST-1:0]                                               hist_live;  // rst_n was high
  logic [HIST-1:0][NUM_SUBCH-1:0][NUM_CAND-1:0]                  hist_valid;
  logic [HIST-1:0][NUM_SUBCH-1:0][NUM_CAND-1:0][       CA_W-1:0] hist_ca0;
  logic [HIST-1:0][NUM_SUBCH-1:0][NUM_CAND-1:0][       CA_W-1:0] hist_ca1;
  logic [HIST-1:0][NUM_SUBCH-1:0][NUM_CAND-1:0][     RANK_W-1:0] hist_cs;
  logic [HIST-1:0][NUM_SUBCH-1:0][NUM_CAND-1:0][     SLOT_W-1:0] hist_slot;
  logic [HIST-1:0][NUM_SUBCH-1:0][NUM_CAND-1:0][REQ_CLASS_W-1:0] hist_class;

  always_ff @(posedge clk) begin
    hist_live  <= {hist_live[0], rst_n};
    hist_valid <= {hist_valid[0], sched_valid};
    hist_ca0   <= {hist_ca0[0], sched_ca0};
    hist_ca1   <= {hist_ca1[0], sched_ca1};
    hist_cs    <= {hist_cs[0], sched_cs};
    hist_slot  <= {hist_slot[0], sched_slot};
    hist_class <= {hist_class[0], sched_class};
  end

  logic seen;  // the offer on cand was made and kept with rst_n high
  assign seen = &hist_live;

  // DRAM-CLOCK TIME
  logic [OFFER_W-1:0] now_offer;
  logic [OFFER_W-1:0] prev_offer;

  assign now_offer = now[STAMP_W-1:SLOT_W];

  always_ff @(posedge clk) begin
    prev_offer <= now_offer;
  end

  a_now_slot0 :
  assert property (@(posedge clk) disable iff (!rst_n) seen |-> now[SLOT_W-1:0] == '0)
  else fail("now is not at slot 0");

  a_now_step :
  assert property (@(posedge clk) disable iff (!rst_n) seen |-> now_offer == prev_offer + 1'b1)
  else fail("now did not advance by one offer");

  // Offer 1 is stamped from time zero
  a_now_first :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(seen) |-> now == '0)
  else fail("offer 1 is not at time 0");

  // RESET
  logic any_valid;

  always_comb begin
    any_valid = 1'b0;
    for (int unsigned subch = 0; subch < NUM_SUBCH; subch++) begin
      for (int unsigned index = 0; index < NUM_CAND; index++) begin
        any_valid |= cand[subch][index].valid;
      end
    end
  end

  a_reset_next :
  assert property (@(posedge clk) !rst_n |=> !any_valid)
  else fail("candidate valid in the cycle after a reset cycle");

  a_reset_after :
  assert property (@(posedge clk) !rst_n |-> ##2 !any_valid)
  else fail("candidate valid two cycles after a reset cycle");

  // TENANT MAP AND DEMAND OF C1
  // The map in force while the offer was in C1, and the demand the tap gave for it then.
  logic [NUM_REQ_CLASSES-1:0][TENANT_W-1:0]           map_q;
  logic                                               demand_live;  // rst_n was high
  logic [NUM_SUBCH-1:0][ALLOW_W-1:0]                  demand_act_q;
  logic [NUM_SUBCH-1:0][NUM_TENANTS-1:0][ALLOW_W-1:0] demand_tenant_q;

  always_ff @(posedge clk) begin
    map_q           <= tenant_map;
    demand_live     <= rst_n;
    demand_act_q    <= demand_act;
    demand_tenant_q <= demand_tenant;
  end

  function automatic logic [ALLOW_W-1:0] clip(int unsigned count);
    return (count >= NUM_PASS) ? ALLOW_W'(NUM_PASS) : ALLOW_W'(count);
  endfunction

  for (genvar subch = 0; subch < NUM_SUBCH; subch++) begin : g_demand
    int unsigned acts;
    int unsigned tenant_acts[NUM_TENANTS];

    always_comb begin
      acts = 0;
      for (int t = 0; t < NUM_TENANTS; t++) tenant_acts[t] = 0;
      for (int c = 0; c < NUM_CAND; c++) begin
        if (cand[subch][c].valid && cand[subch][c].cls == CLS_ACT) begin
          acts++;
          tenant_acts[cand[subch][c].tenant]++;
        end
      end
    end

    a_demand_act :
    assert property (@(posedge clk) disable iff (!rst_n)
      demand_live |-> demand_act_q[subch] == clip(acts))
    else fail($sformatf("subch %0d demand_act %0d for %0d activates", subch, demand_act_q[subch],
                        acts));

    for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
      a_demand_tenant :
      assert property (@(posedge clk) disable iff (!rst_n)
        demand_live |-> demand_tenant_q[subch][t] == clip(tenant_acts[t]))
      else fail($sformatf("subch %0d tenant %0d demand %0d for %0d activates", subch, t,
                          demand_tenant_q[subch][t], tenant_acts[t]));
    end
  end

  // PER CANDIDATE
  for (genvar subch = 0; subch < NUM_SUBCH; subch++) begin : g_subch
    for (genvar index = 0; index < NUM_CAND; index++) begin : g_cand
      cand_t                       cur;
      logic        [NUM_BANKS-1:0] own_bank;
      logic        [NUM_BANKS-1:0] same_bank;
      int unsigned                 scope_bits;
      int unsigned                 scope_size;

      assign cur = cand[subch][index];
      assign scope_size = $countones(cur.scope);

      always_comb begin
        own_bank = '0;
        own_bank[{cur.bg, cur.ba}] = 1'b1;
        same_bank = '0;
        for (int unsigned group = 0; group < NUM_BG; group++) begin
          same_bank[{BG_W'(group), cur.ba}] = 1'b1;
        end
      end

      always_comb begin
        case (cur.cls)
          CLS_ACT, CLS_RD, CLS_WR, CLS_PRE_PB: scope_bits = 1;
          CLS_REF_SB, CLS_RFM_SB, CLS_PRE_SB:  scope_bits = NUM_BG;
          default:                             scope_bits = NUM_BANKS;
        endcase
      end

      // Offer of two cycles earlier
      a_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
        cur.valid == (seen && hist_valid[1][subch][index]))
      else fail($sformatf("subch %0d cand %0d valid differs from the offer", subch, index));

      a_offer :
      assert property (@(posedge clk) disable iff (!rst_n)
        cur.valid |->
          cur.ca0 == hist_ca0[1][subch][index] &&
          cur.ca1 == hist_ca1[1][subch][index] &&
          cur.rank == hist_cs[1][subch][index] &&
          cur.slot == hist_slot[1][subch][index])
      else fail($sformatf("subch %0d cand %0d differs from the offer", subch, index));

      a_fields :
      assert property (@(posedge clk) disable iff (!rst_n)
        cur.valid |->
          cur.bg == cur.ca0[CA_BG_LSB+:BG_W] &&
          cur.ba == cur.ca0[CA_BA_LSB+:BA_W] &&
          cur.two_cycle == !cur.ca0[1])
      else fail($sformatf("subch %0d cand %0d bank or two-cycle field", subch, index));

      // Tenant from the map of C1
      a_tenant :
      assert property (@(posedge clk) disable iff (!rst_n)
        cur.valid |-> cur.tenant == map_q[hist_class[1][subch][index]])
      else
        fail($sformatf(
             "subch %0d cand %0d tenant %0d is not that of class %0d",
             subch,
             index,
             cur.tenant,
             hist_class[1][subch][index]
             ));

      // Stamp
      a_stamp :
      assert property (@(posedge clk) disable iff (!rst_n)
        cur.valid |-> cur.stamp == {now_offer, cur.slot})
      else fail($sformatf("subch %0d cand %0d stamp", subch, index));

      // Empty slot
      a_empty :
      assert property (@(posedge clk) disable iff (!rst_n)
        !cur.valid |-> cur.cls == CLS_NONE && cur.scope == '0)
      else fail($sformatf("subch %0d cand %0d empty slot with a class or scope", subch, index));

      // Bank scope
      a_class :
      assert property (@(posedge clk) disable iff (!rst_n) cur.valid |-> cur.cls != CLS_NONE)
      else fail($sformatf("subch %0d cand %0d valid with no class", subch, index));

      a_scope_count :
      assert property (@(posedge clk) disable iff (!rst_n) cur.valid |-> scope_size == scope_bits)
      else fail($sformatf("subch %0d cand %0d scope size", subch, index));

      a_scope_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
        cur.valid && scope_bits == 1 |-> cur.scope == own_bank)
      else fail($sformatf("subch %0d cand %0d bank scope", subch, index));

      a_scope_same_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
        cur.valid && scope_bits == NUM_BG |-> cur.scope == same_bank)
      else fail($sformatf("subch %0d cand %0d same-bank scope", subch, index));
    end
  end

endmodule
