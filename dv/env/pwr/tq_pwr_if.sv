interface tq_pwr_if (
  input logic clk
);
  import tq_pkg::*;

  // POWER TELEMETRY
  logic              pwr_valid;
  logic [  MW_W-1:0] pwr_sample;
  logic [      15:0] pwr_status;

  // TEMPERATURE TELEMETRY
  logic              temp_valid;
  logic              temp_dimm;
  logic [TEMP_W-1:0] temp_sample;
  logic [      15:0] temp_status;

  // BOARD EMERGENCY
  logic              emergency;
endinterface
