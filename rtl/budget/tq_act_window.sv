// Rolling 16-bucket activate count with its running sum, one per rank, subchannel or channel.
module tq_act_window
  import tq_pkg::*;
#(
    parameter int unsigned MAX_ADD = 1,  // activates that can pass in one cycle
    parameter int unsigned ADD_W   = 1,
    parameter int unsigned COUNT_W = 9,
    parameter int unsigned SUM_W   = 13
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        bucket_end,
    input  logic [ADD_W-1:0]            add,
    output logic [MAX_ADD:0][SUM_W-1:0] sum_next,    // sum after this cycle, per add
    output logic [SUM_W-1:0]            sum
);

  localparam int unsigned NUM_FINISHED = NUM_BUCKETS - 1;

  logic [     COUNT_W-1:0]              current_q;
  logic [NUM_FINISHED-1:0][COUNT_W-1:0] finished_q;  // newest first
  logic [       SUM_W-1:0]              sum_q;

  // OUTCOMES
  // The oldest finished bucket leaves the window at a bucket end.
  logic [       SUM_W-1:0]              kept;
  logic [       MAX_ADD:0][COUNT_W-1:0] count_next;

  assign kept = sum_q - (bucket_end ? SUM_W'(finished_q[NUM_FINISHED-1]) : '0);

  always_comb begin
    for (int unsigned k = 0; k <= MAX_ADD; k++) begin
      sum_next[k]   = kept + SUM_W'(k);
      count_next[k] = current_q + COUNT_W'(k);
    end
  end

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_q  <= '0;
      finished_q <= '0;
      sum_q      <= '0;
    end else begin
      if (bucket_end) begin
        current_q  <= '0;
        finished_q <= {finished_q[NUM_FINISHED-2:0], count_next[add]};
      end else begin
        current_q <= count_next[add];
      end
      sum_q <= sum_next[add];
    end
  end

  assign sum = sum_q;

endmodule
