// Gaussian draw from two uniform draws
function automatic real tq_gauss();
  real u1 = (real'($urandom) + 1.0) / 4294967297.0;
  real u2 = real'($urandom) / 4294967296.0;
  return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
endfunction

typedef enum int {SMP_GOOD, SMP_STATUS, SMP_RANGE, SMP_HIGH, SMP_LOW, SMP_STUCK} tq_smp_e;

// BOARD POWER TELEMETRY
class tq_telem_model;
  virtual tq_pwr_if vif;
  tq_dram_power dram;

  // sensor
  int interval_min = 96, interval_max = 160;
  real sensor_tau = 48.0;      // cycles
  real offset_mw = 0.0;
  real noise_mw = 8.0;         // standard deviation
  real noise_pct = 0.0;        // further standard deviation, in percent of the power
  bit enabled;
  longint sent_cycle[$];       // good samples as sent, for the mean the loop should hold
  int sent_value[$];

  // random faults, per 10,000 samples
  int bp_status, bp_range, bp_high, bp_low, bp_run, bp_dropout;
  int run_len = 9;             // identical values of a stuck run, the first one included
  real high_gain = 1.4, low_gain = 0.5;
  int range_max = 60000;       // PT_RANGE.MAX, so range faults lie above it
  int dropout_min = 600, dropout_max = 1200;
  logic [15:0] bad_status = 16'h0004;

  // directed faults
  int force_bad;               // samples still to be sent with a bad status
  int force_stuck;             // samples still to be sent at stuck_value
  logic [MW_W-1:0] stuck_value;
  longint quiet_until = -1;    // no strobe before this cycle

  // state
  real filt_mw;
  longint next_at;
  int random_stuck;
  logic [MW_W-1:0] random_stuck_value;

  // record
  longint n_samples, n_corrupt, n_kind[6], n_runs;
  longint last_strobe = -1, last_good = -1, first_bad = -1;
  int bad_in_row;
  longint bad_run_strobe[int];  // cycle of the strobe that made the bad run n samples long

  function new(virtual tq_pwr_if vif, tq_dram_power dram);
    this.vif = vif;
    this.dram = dram;
    foreach (n_kind[k]) n_kind[k] = 0;
    vif.pwr_valid = 1'b0;
    vif.pwr_sample = '0;
    vif.pwr_status = '0;
  endfunction

  // Shares of the samples, per 10,000: bad status, above PT_RANGE.MAX, high and low by the two
  // gains, and the first value of a stuck run
  function void corrupt_profile(int status, int range, int high, int low, int run);
    bp_status = status;
    bp_range = range;
    bp_high = high;
    bp_low = low;
    bp_run = run;
  endfunction

  function logic [MW_W-1:0] to_sample(real mw);
    if (mw < 0.0) mw = 0.0;
    if (mw > 65535.0) mw = 65535.0;
    return MW_W'(longint'(mw));
  endfunction

  function void drop_for(longint now, longint cycles);
    quiet_until = now + cycles;
  endfunction

  // Mean of the good samples sent in [from, to), -1 when none
  function real mean_sent(longint from, longint to);
    real sum = 0.0;
    int n = 0;
    foreach (sent_cycle[i]) begin
      if (sent_cycle[i] < from || sent_cycle[i] >= to) continue;
      sum += sent_value[i];
      n++;
    end
    return n == 0 ? -1.0 : sum / n;
  endfunction

  function void clear_record();
    bad_in_row = 0;
    first_bad = -1;
    bad_run_strobe.delete();
  endfunction

  function void step(longint cycle);
    logic [MW_W-1:0] value;
    logic [15:0] status = '0;
    tq_smp_e kind = SMP_GOOD;
    real v;
    int pick;

    vif.pwr_valid = 1'b0;
    filt_mw += (dram.cycle_mw() + offset_mw - filt_mw) / sensor_tau;
    if (!enabled || cycle < quiet_until || cycle < next_at) return;
    next_at = cycle + $urandom_range(interval_max, interval_min);

    v = filt_mw + (noise_mw + noise_pct / 100.0 * filt_mw) * tq_gauss();
    value = to_sample(v);

    // DIRECTED FAULTS FIRST
    pick = $urandom_range(9999);
    if (force_stuck > 0) begin
      force_stuck--;
      value = stuck_value;
      kind = SMP_STUCK;
    end else if (force_bad > 0) begin
      force_bad--;
      status = bad_status;
      kind = SMP_STATUS;
    end else if (random_stuck > 0) begin
      random_stuck--;
      value = random_stuck_value;
      kind = SMP_STUCK;
    end else if (pick < bp_status) begin
      status = bad_status;
      kind = SMP_STATUS;
    end else if (pick < bp_status + bp_range) begin
      value = MW_W'($urandom_range(65535, range_max + 1));
      kind = SMP_RANGE;
    end else if (pick < bp_status + bp_range + bp_high) begin
      value = to_sample(v * high_gain);
      kind = SMP_HIGH;
    end else if (pick < bp_status + bp_range + bp_high + bp_low) begin
      value = to_sample(v * low_gain);
      kind = SMP_LOW;
    end else if (pick < bp_status + bp_range + bp_high + bp_low + bp_run) begin
      random_stuck = run_len - 1;
      random_stuck_value = value;
      n_runs++;
    end else if (pick < bp_status + bp_range + bp_high + bp_low + bp_run + bp_dropout) begin
      drop_for(cycle, $urandom_range(dropout_max, dropout_min));
      return;
    end

    vif.pwr_valid = 1'b1;
    vif.pwr_sample = value;
    vif.pwr_status = status;
    n_samples++;
    n_kind[int'(kind)]++;
    last_strobe = cycle;
    if (kind != SMP_GOOD) n_corrupt++;
    if (kind == SMP_GOOD) begin
      sent_cycle.push_back(cycle);
      sent_value.push_back(int'(value));
      last_good = cycle;
    end

    // High and low samples pass the checks, clamped or not, so they end a bad run
    if (kind inside {SMP_GOOD, SMP_HIGH, SMP_LOW}) begin
      bad_in_row = 0;
    end else begin
      if (bad_in_row == 0) first_bad = cycle;
      bad_in_row++;
      bad_run_strobe[bad_in_row] = cycle;
    end
  endfunction
endclass
