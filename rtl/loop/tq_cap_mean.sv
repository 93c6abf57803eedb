// Mean telemetry power over each estimation period, converted on the shared multiplier.
module tq_cap_mean
  import tq_pkg::*;
  import tq_cap_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     period_end,
    input  logic      [ RECIP_W-1:0] est_recip,
    input  logic      [    MW_W-1:0] pwr_raw,        // last accepted sample, held
    input  logic                     src_switch,
    output logic                     mult_valid,
    output logic      [MULT_A_W-1:0] mult_a,
    output logic      [MULT_B_W-1:0] mult_b,
    output mult_tag_e                mult_tag,
    input  logic                     product_valid,
    input  logic      [  PROD_W-1:0] product,
    input  mult_tag_e                product_tag,
    output logic                     mean_usable,
    output logic      [    MW_W-1:0] mean_mw
);

  localparam int unsigned MEAN_SHIFT = RECIP_HALF_W;
  localparam logic [MW_W-1:0] MW_MAX = '1;

  // PERIOD SUM
  // Saturates rather than wraps, for a period that a commit stretches.
  logic [MEAN_SUM_W-1:0] sum_q;
  logic [  MEAN_SUM_W:0] sum_raw;
  logic [MEAN_SUM_W-1:0] sum_next;
  logic                  whole_q;
  logic                  whole_end;

  assign sum_raw   = (MEAN_SUM_W + 1)'(sum_q) + (MEAN_SUM_W + 1)'(pwr_raw);
  assign sum_next  = sum_raw[MEAN_SUM_W] ? '1 : sum_raw[MEAN_SUM_W-1:0];
  assign whole_end = period_end && whole_q && !src_switch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_q   <= '0;
      whole_q <= 1'b0;
    end else begin
      sum_q <= period_end ? '0 : sum_next;
      if (period_end) whole_q <= 1'b1;
      else if (src_switch) whole_q <= 1'b0;
    end
  end

  // TOTAL AND RECIPROCAL OF THE ENDING PERIOD
  logic [MEAN_SUM_W-1:0] total_q;
  logic [   RECIP_W-1:0] recip_q;

  always_ff @(posedge clk) begin
    if (period_end) begin
      total_q <= sum_next;
      recip_q <= est_recip;
    end
  end

  // MULTIPLIER PASSES
  logic low_due_q;
  logic high_due_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_due_q  <= 1'b0;
      high_due_q <= 1'b0;
    end else begin
      low_due_q  <= whole_end;
      high_due_q <= low_due_q;
    end
  end

  assign mult_valid = low_due_q || high_due_q;
  assign mult_a = high_due_q ? recip_q[RECIP_W-1:RECIP_HALF_W] : recip_q[RECIP_HALF_W-1:0];
  assign mult_b = total_q;
  assign mult_tag = high_due_q ? TAG_MEAN_HIGH : TAG_MEAN_LOW;

  // QUOTIENT
  // The low product adds only its carry above bit 15, so (high + (low >> 16)) >> 16 equals
  // floor(total * recip / 2^32) exactly.
  logic                         low_ready;
  logic                         high_ready;
  logic [PROD_W-MEAN_SHIFT-1:0] low_q;
  logic [             PROD_W:0] quotient_sum;
  logic [       MEAN_SUM_W-1:0] quotient_q;
  logic                         quotient_ready_q;

  assign low_ready    = product_valid && product_tag == TAG_MEAN_LOW;
  assign high_ready   = product_valid && product_tag == TAG_MEAN_HIGH;
  assign quotient_sum = (PROD_W + 1)'(product) + (PROD_W + 1)'(low_q);

  always_ff @(posedge clk) begin
    if (low_ready) low_q <= product[PROD_W-1:MEAN_SHIFT];
    if (high_ready) quotient_q <= quotient_sum[MEAN_SHIFT+:MEAN_SUM_W];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) quotient_ready_q <= 1'b0;
    else quotient_ready_q <= high_ready;
  end

  // MEAN AND ITS USABLE FLAG
  // Any switch from the period's first cycle up to the step voids the mean, because the source
  // then held stale or foreign samples for part of the period.
  logic            live_q;
  logic            usable_q;
  logic [MW_W-1:0] mean_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q   <= 1'b0;
      usable_q <= 1'b0;
      mean_q   <= '0;
    end else begin
      if (period_end) live_q <= whole_end;
      else if (src_switch) live_q <= 1'b0;

      if (src_switch || period_end) usable_q <= 1'b0;
      else if (quotient_ready_q) usable_q <= live_q;

      if (quotient_ready_q) begin
        mean_q <= (quotient_q > MEAN_SUM_W'(MW_MAX)) ? MW_MAX : quotient_q[MW_W-1:0];
      end
    end
  end

  // Bits below the milliwatt are dropped, and the quotient never reaches the top bits
  logic unused_bits;
  assign unused_bits = ^{product[MEAN_SHIFT-1:0], quotient_sum[PROD_W], quotient_sum[MEAN_SHIFT-1:0]};

  assign mean_usable = usable_q;
  assign mean_mw = mean_q;

endmodule
