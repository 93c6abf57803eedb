// Command tap: registers the scheduler offers, decodes them and stamps their DRAM-clock time.
module tq_cmd_tap
  import tq_pkg::*;
(
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic          [NUM_SUBCH-1:0][NUM_CAND-1:0]                  sched_valid,
    input logic          [NUM_SUBCH-1:0][NUM_CAND-1:0][       CA_W-1:0] sched_ca0,
    input logic          [NUM_SUBCH-1:0][NUM_CAND-1:0][       CA_W-1:0] sched_ca1,
    input logic          [NUM_SUBCH-1:0][NUM_CAND-1:0][     RANK_W-1:0] sched_cs,
    input logic          [NUM_SUBCH-1:0][NUM_CAND-1:0][     SLOT_W-1:0] sched_slot,
    input logic          [NUM_SUBCH-1:0][NUM_CAND-1:0][REQ_CLASS_W-1:0] sched_class,
          tq_cfg_if.unit                                                cfg_if,
          tq_cand_if.tap                                                cand_if
);

  localparam int unsigned OFFER_W = STAMP_W - SLOT_W;  // offer index, wraps with the stamp

  // STAGE C1
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]                  c1_valid;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][       CA_W-1:0] c1_ca0;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][       CA_W-1:0] c1_ca1;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][     RANK_W-1:0] c1_cs;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][     SLOT_W-1:0] c1_slot;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][REQ_CLASS_W-1:0] c1_class;
  logic [  OFFER_W-1:0]                                c1_offer;  // n-1 for offer n in C1

  // Offer 1 reaches C1 one cycle after reset, so the index starts one below zero.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= '0;
      c1_offer <= '1;
    end else begin
      c1_valid <= sched_valid;
      c1_offer <= c1_offer + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    c1_ca0  <= sched_ca0;
    c1_ca1  <= sched_ca1;
    c1_cs   <= sched_cs;
    c1_slot <= sched_slot;
  end

  always_ff @(posedge clk) begin
    c1_class <= sched_class;
  end

  // DECODE
  cmd_class_e [NUM_SUBCH-1:0][NUM_CAND-1:0]                dec_cls;
  logic       [NUM_SUBCH-1:0][NUM_CAND-1:0][NUM_BANKS-1:0] dec_scope;

  for (genvar subch = 0; subch < NUM_SUBCH; subch++) begin : g_subch
    for (genvar cand = 0; cand < NUM_CAND; cand++) begin : g_cand
      tq_cmd_decode u_decode (
          .valid(c1_valid[subch][cand]),
          .ca   (c1_ca0[subch][cand]),
          .cls  (dec_cls[subch][cand]),
          .scope(dec_scope[subch][cand])
      );
    end
  end

  // TENANT AND DEMAND
  // The map is read in C1 from the active configuration of that cycle. The demand leaves the tap
  // unregistered, because tq_act_budget and tq_tenant register their permits from it.
  logic [NUM_SUBCH-1:0][   NUM_CAND-1:0][TENANT_W-1:0] c1_tenant;
  logic [NUM_SUBCH-1:0][   NUM_CAND-1:0]               c1_act;
  logic [NUM_SUBCH-1:0][    ALLOW_W-1:0]               demand_act;
  logic [NUM_SUBCH-1:0][NUM_TENANTS-1:0][ ALLOW_W-1:0] demand_tenant;

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        c1_act[s][c]    = dec_cls[s][c] == CLS_ACT;
        c1_tenant[s][c] = c1_valid[s][c] ? cfg_if.cfg.tenant_map[c1_class[s][c]] : '0;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      logic [CAND_W:0] acts;
      acts = '0;
      for (int c = 0; c < NUM_CAND; c++) acts += (CAND_W + 1)'(c1_act[s][c]);
      demand_act[s] = (acts >= (CAND_W + 1)'(NUM_PASS)) ? ALLOW_W'(NUM_PASS) : ALLOW_W'(acts);
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic [CAND_W:0] tenant_acts;
        tenant_acts = '0;
        for (int c = 0; c < NUM_CAND; c++) begin
          tenant_acts += (CAND_W + 1)'(c1_act[s][c] && c1_tenant[s][c] == TENANT_W'(t));
        end
        demand_tenant[s][t] = (tenant_acts >= (CAND_W + 1)'(NUM_PASS)) ? ALLOW_W'(NUM_PASS) :
                                                                          ALLOW_W'(tenant_acts);
      end
    end
  end

  assign cand_if.demand_act    = demand_act;
  assign cand_if.demand_tenant = demand_tenant;

  // STAGE C2
  logic       [NUM_SUBCH-1:0][NUM_CAND-1:0]                c2_valid;
  cmd_class_e [NUM_SUBCH-1:0][NUM_CAND-1:0]                c2_cls;
  logic       [NUM_SUBCH-1:0][NUM_CAND-1:0][NUM_BANKS-1:0] c2_scope;
  logic       [NUM_SUBCH-1:0][NUM_CAND-1:0][     CA_W-1:0] c2_ca0;
  logic       [NUM_SUBCH-1:0][NUM_CAND-1:0][     CA_W-1:0] c2_ca1;
  logic       [NUM_SUBCH-1:0][NUM_CAND-1:0][   RANK_W-1:0] c2_cs;
  logic       [NUM_SUBCH-1:0][NUM_CAND-1:0][   SLOT_W-1:0] c2_slot;
  logic       [NUM_SUBCH-1:0][NUM_CAND-1:0][ TENANT_W-1:0] c2_tenant;
  logic       [  OFFER_W-1:0]                              c2_offer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c2_valid <= '0;
      c2_cls   <= {NUM_SUBCH * NUM_CAND{CLS_NONE}};
      c2_scope <= '0;
      c2_offer <= '1;
    end else begin
      c2_valid <= c1_valid;
      c2_cls   <= dec_cls;
      c2_scope <= dec_scope;
      c2_offer <= c1_offer;
    end
  end

  always_ff @(posedge clk) begin
    c2_ca0  <= c1_ca0;
    c2_ca1  <= c1_ca1;
    c2_cs   <= c1_cs;
    c2_slot <= c1_slot;
  end

  always_ff @(posedge clk) begin
    c2_tenant <= c1_tenant;
  end

  // CANDIDATE RECORDS
  // Fields that are plain bits of the CA word are wired from the C2 registers.
  for (genvar subch = 0; subch < NUM_SUBCH; subch++) begin : g_rec_subch
    for (genvar cand = 0; cand < NUM_CAND; cand++) begin : g_rec_cand
      assign cand_if.cand[subch][cand] = '{
              valid: c2_valid[subch][cand],
              cls: c2_cls[subch][cand],
              rank: c2_cs[subch][cand],
              bg: c2_ca0[subch][cand][CA_BG_LSB+:BG_W],
              ba: c2_ca0[subch][cand][CA_BA_LSB+:BA_W],
              scope: c2_scope[subch][cand],
              slot: c2_slot[subch][cand],
              two_cycle: ~c2_ca0[subch][cand][1],
              ca0: c2_ca0[subch][cand],
              ca1: c2_ca1[subch][cand],
              stamp: {c2_offer, c2_slot[subch][cand]},
              tenant: c2_tenant[subch][cand]
          };
    end
  end

  assign cand_if.now = {c2_offer, SLOT_W'(0)};

  // The tap reads only the map of the configuration
  logic unused_cfg;
  assign unused_cfg = ^{cfg_if.commit, cfg_if.bucket_end, cfg_if.window_end, cfg_if.period_end,
                        cfg_if.bucket};

endmodule
