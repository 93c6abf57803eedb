// Validation, slew clamp, stale timeout and health of one telemetry stream.
module tq_telem_check
  import tq_pkg::*;
#(
    parameter int unsigned DATA_W = 16,
    parameter bit SIGNED = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Active fields of the stream
    input logic [         15:0] status_mask,
    input logic [   DATA_W-1:0] min_value,
    input logic [   DATA_W-1:0] max_value,
    input logic [   DATA_W-1:0] slew,         // unsigned
    input logic [TIMEOUT_W-1:0] stale,
    input logic [    RUN_W-1:0] stuck,
    input logic [    RUN_W-1:0] bad_run,
    input logic [    RUN_W-1:0] good_run,

    input logic              sample_valid,
    input logic [DATA_W-1:0] sample,
    input logic [      15:0] status,

    output logic                  used,         // sample accepted or clamped
    output logic                  restart,      // used, and the reference was invalid before it
    output logic [    DATA_W-1:0] used_value,   // last used value, also the slew reference
    output logic [NUM_REJECT-1:0] reject,
    output logic                  healthy,
    output logic                  healthy_next  // healthy of the next cycle
);

  localparam int unsigned EXT_W = DATA_W + 2;

  function automatic logic signed [EXT_W-1:0] extend(input logic [DATA_W-1:0] value);
    return $signed({{2{SIGNED & value[DATA_W-1]}}, value});
  endfunction

  function automatic logic [RUN_W-1:0] count_up(input logic [RUN_W-1:0] count);
    return (count == '1) ? count : count + RUN_W'(1);
  endfunction

  // STATE
  logic                         armed_q;  // a sample since reset
  logic                         expired_q;  // stale pulse given for this quiet period
  logic        [ TIMEOUT_W-1:0] quiet_q;  // cycles since the last sample
  logic                         last_valid_q;
  logic        [    DATA_W-1:0] last_q;  // last sample that passed status and range
  logic        [     RUN_W-1:0] same_q;  // identical samples in a row
  logic                         ref_valid_q;
  logic        [    DATA_W-1:0] ref_q;
  logic        [     RUN_W-1:0] bad_q;
  logic        [     RUN_W-1:0] good_q;
  logic                         healthy_q;
  logic                         used_q;
  logic                         restart_q;
  logic        [NUM_REJECT-1:0] reject_q;

  // SAMPLE CHECKS
  logic signed [     EXT_W-1:0] sample_ext;
  logic signed [     EXT_W-1:0] upper;
  logic signed [     EXT_W-1:0] lower;
  logic                         status_bad;
  logic                         range_bad;
  logic                         screened;  // passed status and range
  logic        [     RUN_W-1:0] same_next;
  logic                         stuck_bad;
  logic                         rejected;
  logic                         slew_high;
  logic                         slew_low;
  logic        [    DATA_W-1:0] clamped;

  always_comb begin
    sample_ext = extend(sample);
    upper      = extend(ref_q) + $signed({2'b00, slew});
    lower      = extend(ref_q) - $signed({2'b00, slew});

    status_bad = (status & status_mask) != '0;
    range_bad  = (sample_ext < extend(min_value)) || (sample_ext > extend(max_value));
    screened   = !status_bad && !range_bad;
    same_next  = (last_valid_q && sample == last_q) ? count_up(same_q) : RUN_W'(1);
    stuck_bad  = screened && (same_next >= stuck);
    rejected   = !screened || stuck_bad;

    slew_high  = ref_valid_q && (sample_ext > upper);
    slew_low   = ref_valid_q && (sample_ext < lower);
    if (slew_high) clamped = upper[DATA_W-1:0];
    else if (slew_low) clamped = lower[DATA_W-1:0];
    else clamped = sample;
  end

  // STALE TIMEOUT
  logic [TIMEOUT_W-1:0] quiet_next;
  logic                 expire;

  assign quiet_next = (quiet_q == '1) ? quiet_q : quiet_q + TIMEOUT_W'(1);
  assign expire = !sample_valid && armed_q && !expired_q && (quiet_next >= stale);

  // RUNS AND HEALTH
  logic [RUN_W-1:0] bad_next;
  logic [RUN_W-1:0] good_next;
  logic             bad_run_start;
  logic             good_run_done;

  assign bad_next = count_up(bad_q);
  assign good_next = count_up(good_q);
  assign bad_run_start = sample_valid && rejected && (bad_next >= bad_run);
  assign good_run_done = sample_valid && !rejected && (good_next >= good_run);

  always_comb begin
    healthy_next = healthy_q;
    if (expire || bad_run_start) healthy_next = 1'b0;
    else if (good_run_done) healthy_next = 1'b1;
  end

  // REJECT REASON
  logic [NUM_REJECT-1:0] reject_next;

  always_comb begin
    reject_next = '0;
    if (sample_valid) begin
      if (status_bad) reject_next[REJ_STATUS] = 1'b1;
      else if (range_bad) reject_next[REJ_RANGE] = 1'b1;
      else if (stuck_bad) reject_next[REJ_STUCK] = 1'b1;
      else if (slew_high || slew_low) reject_next[REJ_SLEW] = 1'b1;
    end else if (expire) begin
      reject_next[REJ_STALE] = 1'b1;
    end
  end

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q      <= 1'b0;
      expired_q    <= 1'b0;
      quiet_q      <= '0;
      last_valid_q <= 1'b0;
      same_q       <= '0;
      ref_valid_q  <= 1'b0;
      ref_q        <= '0;
      bad_q        <= '0;
      good_q       <= '0;
      healthy_q    <= 1'b0;
      used_q       <= 1'b0;
      restart_q    <= 1'b0;
      reject_q     <= '0;
    end else begin
      used_q    <= sample_valid && !rejected;
      restart_q <= sample_valid && !rejected && !ref_valid_q;
      reject_q  <= reject_next;
      healthy_q <= healthy_next;

      if (sample_valid) begin
        armed_q   <= 1'b1;
        expired_q <= 1'b0;
        quiet_q   <= '0;
      end else if (armed_q && !expired_q) begin
        quiet_q <= quiet_next;
        if (expire) begin
          expired_q   <= 1'b1;
          ref_valid_q <= 1'b0;
          good_q      <= '0;
        end
      end

      if (sample_valid && screened) begin
        last_valid_q <= 1'b1;
        same_q       <= same_next;
      end

      if (sample_valid && rejected) begin
        bad_q  <= bad_next;
        good_q <= '0;
        if (bad_run_start) ref_valid_q <= 1'b0;
      end

      if (sample_valid && !rejected) begin
        ref_q       <= clamped;
        ref_valid_q <= 1'b1;
        bad_q       <= '0;
        good_q      <= good_next;
      end
    end
  end

  // The last sample is compared only while last_valid_q is set, so it needs no reset.
  always_ff @(posedge clk) begin
    if (sample_valid && screened) last_q <= sample;
  end

  assign used       = used_q;
  assign restart    = restart_q;
  assign used_value = ref_q;
  assign reject     = reject_q;
  assign healthy    = healthy_q;

endmodule
