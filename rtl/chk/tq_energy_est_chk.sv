// Bound checks of tq_energy_est: period spacing, multiplier passes and the estimate strobes.
module tq_energy_est_chk
  import tq_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            period_end,
    input logic            low_request,        // period total ready for the low half of RECIP
    input logic            high_request,       // and for the high half one cycle later
    input logic            cmd_low_request,    // command total, one cycle after that
    input logic            cmd_high_request,
    input logic            power_request,      // mean energy ready for the milliwatt factor
    input logic            cmd_power_request,  // mean command energy ready for it
    input logic            mult_in_valid,
    input logic [     2:0] mult_in_tag,
    input logic            mult_out_valid,
    input logic [     2:0] mult_out_tag,
    input logic            est_valid,
    input logic [MW_W-1:0] est_mw,
    input logic [MW_W-1:0] est_cmd_mw
);

  localparam int unsigned END_GAP = 7;  // shortest distance between period ends
  localparam int unsigned MULT_DEPTH = 2;
  localparam int unsigned CMD_DELAY = 2;  // est_valid to the command estimate
  localparam logic [2:0] TAG_LOW = 3'd0;
  localparam logic [2:0] TAG_HIGH = 3'd1;
  localparam logic [2:0] TAG_CMD_LOW = 3'd2;
  localparam logic [2:0] TAG_CMD_HIGH = 3'd3;
  localparam logic [2:0] TAG_POWER = 3'd4;
  localparam logic [2:0] TAG_CMD_POWER = 3'd5;

  // Failures are counted for testbenches that run on past the first one
  int unsigned                       failures = 0;

  // HISTORY
  logic        [   END_GAP-2:0]      end_history_q;  // bit 0 is the previous cycle
  logic        [MULT_DEPTH-1:0]      in_valid_q;  // bit 1 is two cycles back
  logic        [MULT_DEPTH-1:0][2:0] in_tag_q;
  logic                              low_request_q;
  logic                              high_request_q;
  logic                              cmd_low_request_q;
  logic                              high_out_q;
  logic                              cmd_high_out_q;
  logic                              power_out_q;
  logic        [ CMD_DELAY-1:0]      est_valid_q;  // bit 1 is two cycles back
  logic        [      MW_W-1:0]      est_mw_q;
  logic        [      MW_W-1:0]      est_cmd_mw_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_history_q     <= '0;
      in_valid_q        <= '0;
      in_tag_q          <= '0;
      low_request_q     <= 1'b0;
      high_request_q    <= 1'b0;
      cmd_low_request_q <= 1'b0;
      high_out_q        <= 1'b0;
      cmd_high_out_q    <= 1'b0;
      power_out_q       <= 1'b0;
      est_valid_q       <= '0;
      est_mw_q          <= '0;
      est_cmd_mw_q      <= '0;
    end else begin
      end_history_q     <= {end_history_q[END_GAP-3:0], period_end};
      in_valid_q        <= {in_valid_q[0], mult_in_valid};
      in_tag_q          <= {in_tag_q[0], mult_in_tag};
      low_request_q     <= low_request;
      high_request_q    <= high_request;
      cmd_low_request_q <= cmd_low_request;
      high_out_q        <= mult_out_valid && mult_out_tag == TAG_HIGH;
      cmd_high_out_q    <= mult_out_valid && mult_out_tag == TAG_CMD_HIGH;
      power_out_q       <= mult_out_valid && mult_out_tag == TAG_POWER;
      est_valid_q       <= {est_valid_q[0], est_valid};
      est_mw_q          <= est_mw;
      est_cmd_mw_q      <= est_cmd_mw;
    end
  end

  // PERIOD ENDS
  a_period_gap :
  assert property (@(posedge clk) disable iff (!rst_n) period_end |-> end_history_q == '0)
  else begin
    failures++;
    $error("period ends fewer than %0d cycles apart", END_GAP);
  end

  // MULTIPLIER PASSES
  a_one_pass_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        low_request,
        high_request,
        cmd_low_request,
        cmd_high_request,
        power_request,
        cmd_power_request
      }
  ))
  else begin
    failures++;
    $error("two multiplier passes requested in one cycle");
  end

  a_pass_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    mult_in_valid == (low_request || high_request || cmd_low_request || cmd_high_request ||
                      power_request || cmd_power_request))
  else begin
    failures++;
    $error("multiplier in_valid %0d does not match the requests", mult_in_valid);
  end

  a_pass_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    mult_in_valid |->
      mult_in_tag == (cmd_power_request ? TAG_CMD_POWER :
                      power_request     ? TAG_POWER :
                      cmd_high_request  ? TAG_CMD_HIGH :
                      cmd_low_request   ? TAG_CMD_LOW :
                      high_request      ? TAG_HIGH : TAG_LOW))
  else begin
    failures++;
    $error("multiplier pass issued with tag %0d", mult_in_tag);
  end

  a_product_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
    mult_out_valid == in_valid_q[MULT_DEPTH-1] &&
      (!mult_out_valid || mult_out_tag == in_tag_q[MULT_DEPTH-1]))
  else begin
    failures++;
    $error("multiplier result does not follow its request two cycles later");
  end

  a_high_after_low :
  assert property (@(posedge clk) disable iff (!rst_n) high_request == low_request_q)
  else begin
    failures++;
    $error("high half pass not one cycle after the low half");
  end

  a_cmd_low_after_high :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_low_request == high_request_q)
  else begin
    failures++;
    $error("command low half pass not one cycle after the high half of the total");
  end

  a_cmd_high_after_cmd_low :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_high_request == cmd_low_request_q)
  else begin
    failures++;
    $error("command high half pass not one cycle after its low half");
  end

  a_power_after_high :
  assert property (@(posedge clk) disable iff (!rst_n) power_request == high_out_q)
  else begin
    failures++;
    $error("milliwatt pass not one cycle after the high half product");
  end

  a_cmd_power_after_cmd_high :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_power_request == cmd_high_out_q)
  else begin
    failures++;
    $error("command milliwatt pass not one cycle after the command high half product");
  end

  // ESTIMATE STROBE AND VALUES
  a_est_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) est_valid |-> !est_valid_q[0])
  else begin
    failures++;
    $error("est_valid high for two cycles");
  end

  a_est_after_power :
  assert property (@(posedge clk) disable iff (!rst_n) est_valid == power_out_q)
  else begin
    failures++;
    $error("est_valid %0d does not follow the second product", est_valid);
  end

  a_est_mw_held :
  assert property (@(posedge clk) disable iff (!rst_n) !est_valid |-> est_mw == est_mw_q)
  else begin
    failures++;
    $error("est_mw changed without est_valid");
  end

  a_est_cmd_mw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !est_valid_q[CMD_DELAY-1] |-> est_cmd_mw == est_cmd_mw_q)
  else begin
    failures++;
    $error("est_cmd_mw changed other than two cycles after est_valid");
  end

  // The command energy is part of the total, and the conversion is monotonic
  a_est_cmd_within_total :
  assert property (@(posedge clk) disable iff (!rst_n)
                   est_valid_q[CMD_DELAY-1] |-> est_cmd_mw <= est_mw)
  else begin
    failures++;
    $error("est_cmd_mw %0d above est_mw %0d of the same period", est_cmd_mw, est_mw);
  end

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !est_valid && est_mw == '0 && est_cmd_mw == '0)
  else begin
    failures++;
    $error("estimator output not 0 in reset");
  end

endmodule
