// Long stimulus through both filter configurations, logged for fir_check.py.
module tb_fir;
  import tq_pkg::*;
  import tq_tb_pkg::*;

  localparam int SAMPLES = 20000;  // per stream
  localparam int DRAIN_CYCLES = 20;
  localparam int STRETCH = 500;  // samples per stimulus stretch
  localparam int STRETCHES = 5;
  localparam int HOLD_MIN = 12;  // samples at one level in the step stretch
  localparam int HOLD_MAX = 20;

  logic                             clk;
  logic                             rst_n;

  logic                             pwr_in_valid;
  logic                             pwr_in_seed;
  logic [     MW_W-1:0]             pwr_in_value;
  logic                             pwr_out_valid;
  logic [     MW_W-1:0]             pwr_out_value;

  logic                             temp_in_valid;
  logic                             temp_in_seed;
  logic                             temp_in_dimm;
  logic [   TEMP_W-1:0]             temp_in_value;
  logic [NUM_DIMMS-1:0]             temp_out_valid;
  logic [NUM_DIMMS-1:0][TEMP_W-1:0] temp_out_value;

  tq_fir_filter #(
      .NUM_STREAMS(1),
      .DATA_W     (MW_W),
      .SIGNED     (1'b0)
  ) u_pwr_filter (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pwr_in_valid),
      .in_seed  (pwr_in_seed),
      .in_stream(1'b0),
      .in_value (pwr_in_value),
      .out_valid(pwr_out_valid),
      .out_value(pwr_out_value)
  );

  tq_fir_filter #(
      .NUM_STREAMS(NUM_DIMMS),
      .DATA_W     (TEMP_W),
      .SIGNED     (1'b1)
  ) u_temp_filter (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (temp_in_valid),
      .in_seed  (temp_in_seed),
      .in_stream(temp_in_dimm),
      .in_value (temp_in_value),
      .out_valid(temp_out_valid),
      .out_value(temp_out_value)
  );

  tq_tb_clock u_clock (.clk(clk));

  int unsigned seed;
  int          log_file;
  int          sent     [3];  // power, DIMM 0, DIMM 1
  int          received [3];
  int          level    [3];
  int          seeds    [3];
  int          hold     [3];
  int          unknown;

  function automatic int as_temp(logic [TEMP_W-1:0] value);
    logic signed [TEMP_W-1:0] signed_value;
    signed_value = value;
    return int'(signed_value);
  endfunction

  // STIMULUS
  // Steps, noise and full-scale values, with stretches that swing between the two extremes
  function automatic int next_value(int stream, int low, int high);
    int value;
    int phase;
    phase = (sent[stream] / STRETCH) % STRETCHES;
    if (chance(20)) level[stream] = pick(low, high);
    case (phase)
      0: value = level[stream] + pick(-200, 200);
      1: value = chance(500) ? low : high;
      2: value = level[stream] + pick(-20000, 20000);
      3: value = chance(100) ? (chance(500) ? low : high) : level[stream] + pick(-3, 3);
      default: begin
        // Six samples after a step from a to b the sum is 512 (a + b), a tie whenever a + b is odd
        if (hold[stream] == 0) begin
          level[stream] = pick(low, high);
          hold[stream]  = pick(HOLD_MIN, HOLD_MAX);
        end
        hold[stream]--;
        value = level[stream];
      end
    endcase
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // Restarts are rare, and frequent in the stretches that swing between the extremes. The first
  // sample of a stream restarts it whether or not the seed input is set.
  function automatic bit next_seed(int stream);
    bit seed_in;
    seed_in = chance(((sent[stream] / STRETCH) % STRETCHES == 1) ? 30 : 2);
    seeds[stream] += int'(seed_in || sent[stream] == 0);
    return seed_in;
  endfunction

  function automatic string input_kind(int stream, bit seed_in);
    return (seed_in || sent[stream] == 0) ? "seed" : "in";
  endfunction

  // LOGGING
  always @(posedge clk) begin
    if (rst_n) begin
      if (pwr_out_valid) begin
        $fdisplay(log_file, "out 2 %0d", pwr_out_value);
        received[0]++;
        if ($isunknown(pwr_out_value)) unknown++;
      end
      for (int d = 0; d < NUM_DIMMS; d++) begin
        if (temp_out_valid[d]) begin
          $fdisplay(log_file, "out %0d %0d", d, as_temp(temp_out_value[d]));
          received[d+1]++;
          if ($isunknown(temp_out_value[d])) unknown++;
        end
      end
    end
  end

  initial begin
    string path;
    int cycles;
    seed = seed_from_args();
    if (!$value$plusargs("log=%s", path)) $fatal(1, "tb_fir needs +log=<file>");
    log_file = $fopen(path, "w");
    if (log_file == 0) $fatal(1, "cannot open %s", path);
    foreach (sent[s]) begin
      sent[s] = 0;
      received[s] = 0;
      seeds[s] = 0;
      hold[s] = 0;
    end
    level[0] = 20000;
    level[1] = 600;
    level[2] = 700;
    unknown = 0;
    cycles = 0;

    pwr_in_valid = 1'b0;
    pwr_in_seed = 1'b0;
    pwr_in_value = '0;
    temp_in_valid = 1'b0;
    temp_in_seed = 1'b0;
    temp_in_dimm = 1'b0;
    temp_in_value = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (sent[0] < SAMPLES || sent[1] < SAMPLES || sent[2] < SAMPLES) begin
      int rate;
      int dimm;
      rate = ((cycles / 3000) % 2 == 0) ? 1000 : 300;
      pwr_in_valid = sent[0] < SAMPLES && chance(rate);
      pwr_in_seed = chance(500);
      if (pwr_in_valid) begin
        pwr_in_seed  = next_seed(0);
        pwr_in_value = MW_W'(next_value(0, 0, 65535));
        $fdisplay(log_file, "%s 2 %0d", input_kind(0, pwr_in_seed), pwr_in_value);
        sent[0]++;
      end
      dimm = int'($urandom_range(1));
      if (sent[dimm+1] >= SAMPLES) dimm = 1 - dimm;
      temp_in_valid = sent[dimm+1] < SAMPLES && chance(rate);
      temp_in_dimm  = 1'(dimm);
      temp_in_seed  = chance(500);
      if (temp_in_valid) begin
        temp_in_seed  = next_seed(dimm + 1);
        temp_in_value = TEMP_W'(next_value(dimm + 1, -32768, 32767));
        $fdisplay(log_file, "%s %0d %0d", input_kind(dimm + 1, temp_in_seed), dimm, as_temp(
                  temp_in_value));
        sent[dimm+1]++;
      end
      @(negedge clk);
      cycles++;
    end
    pwr_in_valid  = 1'b0;
    temp_in_valid = 1'b0;
    repeat (DRAIN_CYCLES) @(negedge clk);
    $fclose(log_file);

    if (received[0] != sent[0] || received[1] != sent[1] || received[2] != sent[2] || unknown != 0)
    begin
      $display("tb_fir sent %0d/%0d/%0d received %0d/%0d/%0d unknown %0d FAIL", sent[0], sent[1],
               sent[2], received[0], received[1], received[2], unknown);
      $fatal(1, "tb_fir failed");
    end
    $display("tb_fir seed=%0d cycles=%0d samples %0d/%0d/%0d restarts %0d/%0d/%0d logged", seed,
             cycles, sent[0], sent[1], sent[2], seeds[0], seeds[1], seeds[2]);
    $finish;
  end

endmodule
