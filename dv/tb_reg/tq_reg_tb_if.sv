// Testbench-side signals and monitors of the register tests.
interface tq_reg_tb_if
  import tq_pkg::*;
(
  input logic clk
);
  logic rst_n = 1'b0;
  logic irq;
  logic pready;

  // SCHEDULER OFFER
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]             sched_valid = '0;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][CA_W-1:0]   sched_ca0 = '0;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][CA_W-1:0]   sched_ca1 = '0;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][RANK_W-1:0] sched_cs = '0;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][SLOT_W-1:0] sched_slot = '0;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][REQ_CLASS_W-1:0] sched_class = '0;

  // PHY LANES
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0]           phy_valid;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][CA_W-1:0] phy_ca0;

  // POOL RING
  // The ring input is tied to 0, as in a standalone channel, unless ring_loop feeds the output
  // straight back to the input, a ring of one instance with no hop stages.
  bit                ring_loop = 1'b0;
  logic              inject_valid = 1'b0;  // a flit from the testbench, ahead of the loop
  logic [FLIT_W-1:0] inject_data = '0;
  logic              pool_valid_out;
  logic [FLIT_W-1:0] pool_data_out;

  // HOT-BANK HINT
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] rh_hot;
  int                flits_out = 0;
  longint            flit_out_cycle = -1;
  logic [FLIT_W-1:0] flit_out_data;
  always @(negedge clk)
    if (pool_valid_out === 1'b1) begin
      flits_out++;
      flit_out_cycle = cycle;
      flit_out_data  = pool_data_out;
    end

  // CYCLE COUNT
  // Reads the index of the current cycle both at its rising edge and at its falling edge
  longint cycle = 0;
  always @(negedge clk) cycle <= cycle + 1;

  // RESET AND IRQ MONITOR
  // PREADY and irq_o must be low in every cycle in which rst_n is low, after the first release
  bit     irq_prev = 1'b0;
  bit     started = 1'b0;
  longint irq_rise_cycle = -1;
  int     irq_rises = 0;
  int     reset_checks = 0;
  int     reset_errors = 0;

  always @(negedge clk) begin
    if (started && rst_n === 1'b0) begin
      reset_checks++;
      if (pready !== 1'b0) begin
        reset_errors++;
        $display("ERROR cycle=%0d: PREADY high during reset", cycle);
      end
      if (irq !== 1'b0) begin
        reset_errors++;
        $display("ERROR cycle=%0d: irq_o high during reset", cycle);
      end
      if (pool_valid_out !== 1'b0) begin
        reset_errors++;
        $display("ERROR cycle=%0d: pool_valid_o high during reset", cycle);
      end
    end
    if (rst_n === 1'b1) started = 1'b1;
    if (irq === 1'b1 && !irq_prev) begin
      irq_rise_cycle = cycle;
      irq_rises++;
    end
    irq_prev = irq === 1'b1;
  end

  // Reserved one-cycle commands (CA[4:0] = H H H L L) and all-bank refreshes seen on the PHY lanes
  int     phy_unknown = 0;
  int     phy_refab = 0;
  longint phy_refab_cycle = -1;
  always @(negedge clk)
    for (int s = 0; s < NUM_SUBCH; s++)
      for (int l = 0; l < NUM_PASS; l++)
        if (phy_valid[s][l] === 1'b1) begin
          if (phy_ca0[s][l][4:0] == 5'b00111) phy_unknown++;
          if (phy_ca0[s][l][4:0] == 5'b10011 && phy_ca0[s][l][CA_REF_NOT_RFM] &&
              !phy_ca0[s][l][CA_SAME_BANK]) begin
            phy_refab++;
            phy_refab_cycle = cycle;
          end
        end

endinterface
