// Transposed-form FIR smoothing filter for one or more interleaved sample streams.
module tq_fir_filter
  import tq_fir_coef_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 1,
    parameter int unsigned DATA_W = 16,
    parameter bit SIGNED = 1'b0,
    localparam int unsigned STREAM_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                in_valid,
    input logic [STREAM_W-1:0] in_stream,
    input logic [  DATA_W-1:0] in_value,

    output logic [NUM_STREAMS-1:0]             out_valid,
    output logic [NUM_STREAMS-1:0][DATA_W-1:0] out_value   // held between strobes
);

  localparam int unsigned X_W = DATA_W + 1;
  localparam int unsigned ACC_W = X_W + FIR_FRAC_W + 1;
  localparam int unsigned DELAYS = FIR_TAPS - 1;
  localparam logic [FIR_FRAC_W-1:0] HALF = FIR_FRAC_W'(1) << (FIR_FRAC_W - 1);

  // PRODUCTS
  logic [X_W-1:0] x;
  assign x = {SIGNED & in_value[DATA_W-1], in_value};

  logic                               graph_valid;
  logic [    STREAM_W-1:0]            graph_stream;
  logic [FIR_DISTINCT-1:0][ACC_W-1:0] product;

  tq_fir_graph #(
      .X_W   (X_W),
      .PROD_W(ACC_W),
      .TAG_W (STREAM_W)
  ) u_graph (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_tag   (in_stream),
      .in_x     (x),
      .out_valid(graph_valid),
      .out_tag  (graph_stream),
      .product  (product)
  );

  // DELAY LINES
  // delay_q[s][k] is the partial sum of taps k+1 and up, waiting for the next sample of stream s.
  logic [NUM_STREAMS-1:0][DELAYS-1:0][ACC_W-1:0] delay_q;
  logic [     DELAYS-1:0][ ACC_W-1:0]            delay_next;
  logic [      ACC_W-1:0]                        sum_next;
  logic [      ACC_W-1:0]                        sum_q;
  logic                                          sum_valid_q;
  logic [   STREAM_W-1:0]                        sum_stream_q;

  always_comb begin
    for (int unsigned k = 0; k + 1 < DELAYS; k++) begin
      delay_next[k] = product[fir_index(k+1)] + delay_q[graph_stream][k+1];
    end
    delay_next[DELAYS-1] = product[fir_index(FIR_TAPS-1)];
    sum_next = product[fir_index(0)] + delay_q[graph_stream][0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_q     <= '0;
      sum_valid_q <= 1'b0;
    end else begin
      if (graph_valid) delay_q[graph_stream] <= delay_next;
      sum_valid_q <= graph_valid;
    end
  end

  always_ff @(posedge clk) begin
    sum_q        <= sum_next;
    sum_stream_q <= graph_stream;
  end

  // RESCALE
  // Every coefficient is positive, so the rounded result always fits DATA_W.
  logic [ACC_W-FIR_FRAC_W-1:0] whole;
  logic [      FIR_FRAC_W-1:0] fraction;
  logic                        round_up;
  logic [          DATA_W-1:0] rounded;

  assign whole = sum_q[ACC_W-1:FIR_FRAC_W];
  assign fraction = sum_q[FIR_FRAC_W-1:0];
  assign round_up = (fraction > HALF) || ((fraction == HALF) && whole[0]);
  assign rounded = DATA_W'(whole + (ACC_W - FIR_FRAC_W)'(round_up));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= '0;
      out_value <= '0;
    end else begin
      out_valid <= '0;
      if (sum_valid_q) begin
        out_valid[sum_stream_q] <= 1'b1;
        out_value[sum_stream_q] <= rounded;
      end
    end
  end

endmodule
