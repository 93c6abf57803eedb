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
    input logic                in_seed,    // restart the stream as if every input had been this one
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
  logic                               graph_seed;
  logic [    STREAM_W-1:0]            graph_stream;
  logic [         X_W-1:0]            graph_x;
  logic [FIR_DISTINCT-1:0][ACC_W-1:0] product;

  tq_fir_graph #(
      .X_W   (X_W),
      .PROD_W(ACC_W),
      .TAG_W (STREAM_W + 1)
  ) u_graph (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_tag   ({in_seed, in_stream}),
      .in_x     (x),
      .out_valid(graph_valid),
      .out_tag  ({graph_seed, graph_stream}),
      .out_x    (graph_x),
      .product  (product)
  );

  // SEED STATE
  // For a constant input c, delay k holds c times the sum of taps k+1 to 11. The table is
  // symmetric and sums to 1024, so the second half of the line holds prefix sums of the products
  // and the first half 1024c less a prefix sum. The lower prefix sums count up from tap 0 and the
  // upper ones down from 512c, which keeps the seed within three adders.
  logic [       ACC_W-1:0]            seed_whole;  // 1024c
  logic [       ACC_W-1:0]            seed_half;  // 512c
  logic [FIR_DISTINCT-1:0][ACC_W-1:0] prefix;  // c times the sum of taps 0 to m
  logic [      DELAYS-1:0][ACC_W-1:0] seed_delay;

  assign seed_whole = ACC_W'($signed(graph_x)) <<< FIR_FRAC_W;
  assign seed_half  = ACC_W'($signed(graph_x)) <<< (FIR_FRAC_W - 1);

  always_comb begin
    logic [ACC_W-1:0] running;

    running   = product[0];
    prefix[0] = running;
    for (int unsigned m = 1; m < FIR_DISTINCT / 2; m++) begin
      running   = running + product[m];
      prefix[m] = running;
    end

    running = seed_half;
    prefix[FIR_DISTINCT-1] = running;
    for (int m = int'(FIR_DISTINCT) - 2; m >= int'(FIR_DISTINCT / 2); m--) begin
      running   = running - product[m+1];
      prefix[m] = running;
    end

    for (int unsigned k = 0; k < DELAYS; k++) begin
      if (k + 1 < FIR_DISTINCT) seed_delay[k] = seed_whole - prefix[k];
      else seed_delay[k] = prefix[DELAYS-1-k];
    end
  end

  // DELAY LINES
  // delay_q[s][k] is the partial sum of taps k+1 and up, waiting for the next sample of stream s.
  // A stream's line is loaded whole by its first sample after reset, so it needs no reset.
  logic [NUM_STREAMS-1:0][DELAYS-1:0][ACC_W-1:0] delay_q;
  logic [NUM_STREAMS-1:0]                        primed_q;  // the stream has had a sample
  logic                                          restart;
  logic [     DELAYS-1:0][ ACC_W-1:0]            delay_next;
  logic [      ACC_W-1:0]                        sum_next;
  logic [      ACC_W-1:0]                        sum_q;
  logic                                          sum_valid_q;
  logic [   STREAM_W-1:0]                        sum_stream_q;

  assign restart = graph_seed || !primed_q[graph_stream];

  always_comb begin
    for (int unsigned k = 0; k + 1 < DELAYS; k++) begin
      delay_next[k] = product[fir_index(k+1)] + delay_q[graph_stream][k+1];
    end
    delay_next[DELAYS-1] = product[fir_index(FIR_TAPS-1)];
    sum_next = product[fir_index(0)] + delay_q[graph_stream][0];
    if (restart) begin
      delay_next = seed_delay;
      sum_next   = seed_whole;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      primed_q    <= '0;
      sum_valid_q <= 1'b0;
    end else begin
      if (graph_valid) primed_q[graph_stream] <= 1'b1;
      sum_valid_q <= graph_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (graph_valid) delay_q[graph_stream] <= delay_next;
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
