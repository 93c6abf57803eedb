// Rolling 16-bucket activate count with its running sum, one per rank, subchannel or channel.
module tq_act_window
  import tq_pkg::*;
#(
    parameter int unsigned MAX_ADD = 1,  // activates that can pass in one cycle
    parameter int unsigned ADD_W   = 1,
    parameter int unsigned COUNT_W = 9,
    parameter int unsigned SUM_W   = 13
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      bucket_end,
    input  logic [$clog2(NUM_BUCKETS)-1:0]            bucket,
    input  logic [              ADD_W-1:0]            add,
    output logic [              MAX_ADD:0][SUM_W-1:0] sum_next,    // sum after this cycle, per add
    output logic [              SUM_W-1:0]            sum
);

  localparam int unsigned BUCKET_W = $clog2(NUM_BUCKETS);

  logic [NUM_BUCKETS-1:0][COUNT_W-1:0] count_q;
  logic [      SUM_W-1:0]              sum_q;

  // OUTCOMES
  // The bucket after the current one is the oldest in the window and is reused next.
  logic [   BUCKET_W-1:0]              oldest;
  logic [      SUM_W-1:0]              kept;
  logic [      MAX_ADD:0][COUNT_W-1:0] count_next;

  assign oldest = bucket + 1'b1;
  assign kept   = sum_q - (bucket_end ? SUM_W'(count_q[oldest]) : '0);

  always_comb begin
    for (int unsigned k = 0; k <= MAX_ADD; k++) begin
      sum_next[k]   = kept + SUM_W'(k);
      count_next[k] = count_q[bucket] + COUNT_W'(k);
    end
  end

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      sum_q   <= '0;
    end else begin
      count_q[bucket] <= count_next[add];
      if (bucket_end) begin
        count_q[oldest] <= '0;
      end
      sum_q <= sum_next[add];
    end
  end

  assign sum = sum_q;

endmodule
