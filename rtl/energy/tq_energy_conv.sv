// Period accumulators and the conversion of their totals to milliwatts on the shared multiplier.
module tq_energy_conv
  import tq_pkg::*;
#(
    parameter int unsigned CYCLE_W = 20,
    parameter int unsigned ACC_W   = 40
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [RECIP_W-1:0] est_recip,
    input  logic               period_end,
    input  logic [CYCLE_W-1:0] cycle_energy,
    input  logic [CYCLE_W-1:0] cycle_cmd_energy,
    input  logic               cycle_last,
    output logic               est_valid,
    output logic [   MW_W-1:0] est_mw,
    output logic [   MW_W-1:0] est_cmd_mw
);

  // The reciprocal goes through the multiplier in two halves
  localparam int unsigned HALF_W = RECIP_W / 2;
  localparam int unsigned PROD_W = ACC_W + HALF_W;
  localparam int unsigned POWER_SHIFT = 16;
  localparam int unsigned POWER_W = PROD_W - POWER_SHIFT;
  localparam int unsigned TAG_W = 3;

  // 0.32 mW per pJ per cycle at 3.125 ns, times 2^16, rounded up
  localparam logic [HALF_W-1:0] MW_FACTOR = 20972;
  localparam logic [MW_W-1:0] MW_MAX = '1;

  // Passes of one period, issued in this order
  typedef enum logic [TAG_W-1:0] {
    PASS_LOW       = 3'd0,  // total times the low half of the reciprocal
    PASS_HIGH      = 3'd1,
    PASS_CMD_LOW   = 3'd2,  // command total, the same two halves
    PASS_CMD_HIGH  = 3'd3,
    PASS_POWER     = 3'd4,  // mean energy per cycle times MW_FACTOR
    PASS_CMD_POWER = 3'd5
  } pass_e;

  // RECIPROCAL OF THE ENDING PERIOD
  logic [RECIP_W-1:0] recip_q;

  always_ff @(posedge clk) begin
    if (period_end) recip_q <= est_recip;
  end

  // ACCUMULATORS
  // Saturate rather than wrap, for a period that runs long after a commit.
  logic [ACC_W-1:0] acc_q;
  logic [  ACC_W:0] acc_sum;
  logic [ACC_W-1:0] acc_next;
  logic [ACC_W-1:0] total_q;
  logic [ACC_W-1:0] cmd_acc_q;
  logic [  ACC_W:0] cmd_acc_sum;
  logic [ACC_W-1:0] cmd_acc_next;
  logic [ACC_W-1:0] cmd_total_q;
  logic             total_valid_q;
  logic             high_due_q;
  logic             cmd_low_due_q;
  logic             cmd_high_due_q;

  assign acc_sum      = (ACC_W + 1)'(acc_q) + (ACC_W + 1)'(cycle_energy);
  assign acc_next     = acc_sum[ACC_W] ? '1 : acc_sum[ACC_W-1:0];
  assign cmd_acc_sum  = (ACC_W + 1)'(cmd_acc_q) + (ACC_W + 1)'(cycle_cmd_energy);
  assign cmd_acc_next = cmd_acc_sum[ACC_W] ? '1 : cmd_acc_sum[ACC_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_q         <= '0;
      total_valid_q <= 1'b0;
      high_due_q    <= 1'b0;
    end else begin
      acc_q         <= cycle_last ? '0 : acc_next;
      total_valid_q <= cycle_last;
      high_due_q    <= total_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_acc_q      <= '0;
      cmd_low_due_q  <= 1'b0;
      cmd_high_due_q <= 1'b0;
    end else begin
      cmd_acc_q      <= cycle_last ? '0 : cmd_acc_next;
      cmd_low_due_q  <= high_due_q;
      cmd_high_due_q <= cmd_low_due_q;
    end
  end

  always_ff @(posedge clk) begin
    if (cycle_last) begin
      total_q     <= acc_next;
      cmd_total_q <= cmd_acc_next;
    end
  end

  // MULTIPLIER PASSES
  // Period ends at least 7 cycles apart keep the passes of two periods out of each other's cycles.
  logic               mult_in_valid;
  logic  [ ACC_W-1:0] mult_a;
  logic  [HALF_W-1:0] mult_b;
  pass_e              mult_in_pass;
  logic               mult_out_valid;
  logic  [PROD_W-1:0] mult_product;
  logic  [ TAG_W-1:0] mult_out_tag;
  logic  [ ACC_W-1:0] mean_q;
  logic               mean_valid_q;
  logic               cmd_mean_valid_q;

  always_comb begin
    mult_in_valid = total_valid_q || high_due_q || cmd_low_due_q || cmd_high_due_q ||
                    mean_valid_q || cmd_mean_valid_q;
    mult_a = total_q;
    mult_b = recip_q[HALF_W-1:0];
    mult_in_pass = PASS_LOW;
    if (cmd_mean_valid_q) begin
      mult_a       = mean_q;
      mult_b       = MW_FACTOR;
      mult_in_pass = PASS_CMD_POWER;
    end else if (mean_valid_q) begin
      mult_a       = mean_q;
      mult_b       = MW_FACTOR;
      mult_in_pass = PASS_POWER;
    end else if (cmd_high_due_q) begin
      mult_a       = cmd_total_q;
      mult_b       = recip_q[RECIP_W-1:HALF_W];
      mult_in_pass = PASS_CMD_HIGH;
    end else if (cmd_low_due_q) begin
      mult_a       = cmd_total_q;
      mult_b       = recip_q[HALF_W-1:0];
      mult_in_pass = PASS_CMD_LOW;
    end else if (high_due_q) begin
      mult_a       = total_q;
      mult_b       = recip_q[RECIP_W-1:HALF_W];
      mult_in_pass = PASS_HIGH;
    end
  end

  tq_mult #(
      .A_W  (ACC_W),
      .B_W  (HALF_W),
      .TAG_W(TAG_W)
  ) u_mult (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mult_in_valid),
      .a        (mult_a),
      .b        (mult_b),
      .in_tag   (mult_in_pass),
      .out_valid(mult_out_valid),
      .product  (mult_product),
      .out_tag  (mult_out_tag)
  );

  // MEAN ENERGY PER CYCLE
  // The low half product adds only its carry above bit 15, so (high + (low >> 16)) >> 16 equals
  // floor(total * recip / 2^32) exactly. The total and the command total take turns in low_q and
  // mean_q.
  pass_e                     out_pass;
  logic                      low_ready;
  logic                      high_ready;
  logic                      power_ready;
  logic                      cmd_high_ready;
  logic                      cmd_power_ready;
  logic  [PROD_W-HALF_W-1:0] low_q;
  logic  [         PROD_W:0] mean_sum;

  assign out_pass        = pass_e'(mult_out_tag);
  assign low_ready       = mult_out_valid && (out_pass == PASS_LOW || out_pass == PASS_CMD_LOW);
  assign high_ready      = mult_out_valid && out_pass == PASS_HIGH;
  assign cmd_high_ready  = mult_out_valid && out_pass == PASS_CMD_HIGH;
  assign power_ready     = mult_out_valid && out_pass == PASS_POWER;
  assign cmd_power_ready = mult_out_valid && out_pass == PASS_CMD_POWER;
  assign mean_sum        = (PROD_W + 1)'(mult_product) + (PROD_W + 1)'(low_q);

  always_ff @(posedge clk) begin
    if (low_ready) low_q <= mult_product[PROD_W-1:HALF_W];
    if (high_ready || cmd_high_ready) mean_q <= mean_sum[HALF_W+:ACC_W];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mean_valid_q     <= 1'b0;
      cmd_mean_valid_q <= 1'b0;
    end else begin
      mean_valid_q     <= high_ready;
      cmd_mean_valid_q <= cmd_high_ready;
    end
  end

  // SATURATED RESULTS
  logic [POWER_W-1:0] power_full;
  logic [   MW_W-1:0] power_sat;
  logic [   MW_W-1:0] est_mw_q;
  logic [   MW_W-1:0] est_cmd_mw_q;
  logic               est_valid_q;

  assign power_full = mult_product[PROD_W-1:POWER_SHIFT];
  assign power_sat  = (power_full > POWER_W'(MW_MAX)) ? MW_MAX : power_full[MW_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      est_mw_q     <= '0;
      est_cmd_mw_q <= '0;
      est_valid_q  <= 1'b0;
    end else begin
      est_valid_q <= power_ready;
      if (power_ready) est_mw_q <= power_sat;
      if (cmd_power_ready) est_cmd_mw_q <= power_sat;
    end
  end

  // Bits below the picojoule and the milliwatt are dropped, and the mean never reaches bit 40
  logic unused_bits;
  assign unused_bits = ^{mult_product[HALF_W-1:0], mean_sum[PROD_W], mean_sum[HALF_W-1:0]};

  assign est_valid   = est_valid_q;
  assign est_mw      = est_mw_q;
  assign est_cmd_mw  = est_cmd_mw_q;

endmodule
