// Thermal step of one DIMM with hysteresis on the way down and a safe step while lost.
module tq_therm_step
  import tq_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               temp_valid,
    input  logic [     TEMP_W-1:0]             temp,
    input  logic                               temp_lost,
    input  logic [THERM_STEPS-1:0][TEMP_W-1:0] therm_up,
    input  logic [     TEMP_W-1:0]             hyst,
    input  logic [     STEP_W-1:0]             safe_step,
    output logic [     STEP_W-1:0]             step,
    output logic                               step_change
);

  // Two bits above TEMP_W keep a threshold less the hysteresis from wrapping
  localparam int unsigned WIDE_W = TEMP_W + 2;
  localparam logic [STEP_W-1:0] TOP_STEP = STEP_W'(THERM_STEPS);

  // THRESHOLDS
  logic signed [     WIDE_W-1:0] sample;
  logic        [THERM_STEPS-1:0] above_up;
  logic        [THERM_STEPS-1:0] above_down;

  always_comb begin
    sample = WIDE_W'(signed'(temp));
    for (int unsigned j = 0; j < THERM_STEPS; j++) begin
      logic signed [WIDE_W-1:0] rise_at;
      logic signed [WIDE_W-1:0] fall_at;
      rise_at       = WIDE_W'(signed'(therm_up[j]));
      fall_at       = rise_at - signed'(WIDE_W'(hyst));
      above_up[j]   = sample >= rise_at;
      above_down[j] = sample >= fall_at;
    end
  end

  // Highest threshold met, 0 for none
  function automatic logic [STEP_W-1:0] highest(input logic [THERM_STEPS-1:0] met);
    logic [STEP_W-1:0] found;
    found = '0;
    for (int unsigned j = 0; j < THERM_STEPS; j++) begin
      if (met[j]) found = STEP_W'(j + 1);
    end
    return found;
  endfunction

  // NEXT STEP
  logic [STEP_W-1:0] step_q;
  logic              change_q;
  logic [STEP_W-1:0] up_step;
  logic [STEP_W-1:0] down_step;
  logic [STEP_W-1:0] held_step;
  logic [STEP_W-1:0] safe;
  logic [STEP_W-1:0] step_next;

  always_comb begin
    up_step   = highest(above_up);
    down_step = highest(above_down);
    held_step = (down_step < step_q) ? down_step : step_q;
    safe      = (safe_step > TOP_STEP) ? TOP_STEP : safe_step;

    if (temp_lost) step_next = safe;
    else if (temp_valid) step_next = (up_step > held_step) ? up_step : held_step;
    else step_next = step_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q   <= '0;
      change_q <= 1'b0;
    end else begin
      step_q   <= step_next;
      change_q <= step_next != step_q;
    end
  end

  assign step        = step_q;
  assign step_change = change_q;

endmodule
