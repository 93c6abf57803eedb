// Coefficients of the telemetry smoothing filters.
package tq_fir_coef_pkg;

  localparam int unsigned FIR_TAPS = 12;
  localparam int unsigned FIR_DISTINCT = FIR_TAPS / 2;  // symmetric
  localparam int unsigned FIR_FRAC_W = 10;  // coefficients sum to 2^FIR_FRAC_W

  // Distinct coefficients, outer taps first
  localparam int unsigned FIR_COEF[FIR_DISTINCT] = '{6, 17, 49, 100, 152, 188};

  // Index into FIR_COEF of every tap
  function automatic int unsigned fir_index(input int unsigned tap);
    return (tap < FIR_DISTINCT) ? tap : FIR_TAPS - 1 - tap;
  endfunction

endpackage
