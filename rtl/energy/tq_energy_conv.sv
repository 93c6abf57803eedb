// Period accumulator and the conversion of its total to milliwatts on the shared multiplier.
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
    input  logic               cycle_last,
    output logic               est_valid,
    output logic [   MW_W-1:0] est_mw
);

  // The reciprocal goes through the multiplier in two halves
  localparam int unsigned HALF_W = RECIP_W / 2;
  localparam int unsigned PROD_W = ACC_W + HALF_W;
  localparam int unsigned POWER_SHIFT = 16;
  localparam int unsigned POWER_W = PROD_W - POWER_SHIFT;

  // 0.32 mW per pJ per cycle at 3.125 ns, times 2^16, rounded up
  localparam logic [HALF_W-1:0] MW_FACTOR = 20972;
  localparam logic [MW_W-1:0] MW_MAX = '1;

  typedef enum logic [1:0] {
    PASS_LOW   = 2'd0,  // total times the low half of the reciprocal
    PASS_HIGH  = 2'd1,
    PASS_POWER = 2'd2   // mean energy per cycle times MW_FACTOR
  } pass_e;

  // RECIPROCAL OF THE ENDING PERIOD
  logic [RECIP_W-1:0] recip_q;

  always_ff @(posedge clk) begin
    if (period_end) recip_q <= est_recip;
  end

  // ACCUMULATOR
  // Saturates rather than wraps, for a period that runs long after a commit.
  logic [ACC_W-1:0] acc_q;
  logic [  ACC_W:0] acc_sum;
  logic [ACC_W-1:0] acc_next;
  logic [ACC_W-1:0] total_q;
  logic             total_valid_q;
  logic             high_due_q;

  assign acc_sum  = (ACC_W + 1)'(acc_q) + (ACC_W + 1)'(cycle_energy);
  assign acc_next = acc_sum[ACC_W] ? '1 : acc_sum[ACC_W-1:0];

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
    if (cycle_last) total_q <= acc_next;
  end

  // MULTIPLIER PASSES
  logic               mult_in_valid;
  logic  [ ACC_W-1:0] mult_a;
  logic  [HALF_W-1:0] mult_b;
  pass_e              mult_in_pass;
  logic               mult_out_valid;
  logic  [PROD_W-1:0] mult_product;
  logic  [       1:0] mult_out_tag;
  logic  [ ACC_W-1:0] mean_q;
  logic               mean_valid_q;

  always_comb begin
    mult_in_valid = total_valid_q || high_due_q || mean_valid_q;
    if (mean_valid_q) begin
      mult_a       = mean_q;
      mult_b       = MW_FACTOR;
      mult_in_pass = PASS_POWER;
    end else if (high_due_q) begin
      mult_a       = total_q;
      mult_b       = recip_q[RECIP_W-1:HALF_W];
      mult_in_pass = PASS_HIGH;
    end else begin
      mult_a       = total_q;
      mult_b       = recip_q[HALF_W-1:0];
      mult_in_pass = PASS_LOW;
    end
  end

  tq_mult #(
      .A_W  (ACC_W),
      .B_W  (HALF_W),
      .TAG_W(2)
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
  // floor(total * recip / 2^32) exactly.
  logic                     low_ready;
  logic                     high_ready;
  logic                     power_ready;
  logic [PROD_W-HALF_W-1:0] low_q;
  logic [         PROD_W:0] mean_sum;

  assign low_ready   = mult_out_valid && pass_e'(mult_out_tag) == PASS_LOW;
  assign high_ready  = mult_out_valid && pass_e'(mult_out_tag) == PASS_HIGH;
  assign power_ready = mult_out_valid && pass_e'(mult_out_tag) == PASS_POWER;
  assign mean_sum    = (PROD_W + 1)'(mult_product) + (PROD_W + 1)'(low_q);

  always_ff @(posedge clk) begin
    if (low_ready) low_q <= mult_product[PROD_W-1:HALF_W];
    if (high_ready) mean_q <= mean_sum[HALF_W+:ACC_W];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) mean_valid_q <= 1'b0;
    else mean_valid_q <= high_ready;
  end

  // SATURATED RESULT
  logic [POWER_W-1:0] power_full;
  logic [   MW_W-1:0] est_mw_q;
  logic               est_valid_q;

  assign power_full = mult_product[PROD_W-1:POWER_SHIFT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      est_mw_q    <= '0;
      est_valid_q <= 1'b0;
    end else begin
      est_valid_q <= power_ready;
      if (power_ready) begin
        est_mw_q <= (power_full > POWER_W'(MW_MAX)) ? MW_MAX : power_full[MW_W-1:0];
      end
    end
  end

  // Bits below the picojoule and the milliwatt are dropped, and the mean never reaches bit 40
  logic unused_bits;
  assign unused_bits = ^{mult_product[HALF_W-1:0], mean_sum[PROD_W], mean_sum[HALF_W-1:0]};

  assign est_valid = est_valid_q;
  assign est_mw    = est_mw_q;

endmodule
