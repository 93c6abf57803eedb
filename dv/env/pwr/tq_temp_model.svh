// DIMM TEMPERATURE, FIRST ORDER FROM DIMM POWER
class tq_temp_model;
  virtual tq_pwr_if vif;
  tq_dram_power dram;
  tq_therm_check check;

  real ambient_c = 45.0;
  real rth_c_per_w = 12.0;
  real tau_cycles = 16000.0;
  real noise_c = 0.05;
  int interval = 48;           // cycles between samples, DIMMs take turns
  bit enabled;

  // a test can steer a DIMM to a target at a fixed rate instead of the thermal model
  bit steer[NUM_DIMMS];
  real target_c[NUM_DIMMS];
  real rate_c_per_cycle[NUM_DIMMS];

  bit silent[NUM_DIMMS];       // temperature source lost
  bit bad[NUM_DIMMS];          // samples carry a bad status
  logic [15:0] bad_status = 16'h0002;

  real temp_c[NUM_DIMMS];
  real dimm_filt_w[NUM_DIMMS];
  longint next_at;
  int turn;
  longint last_strobe[NUM_DIMMS];
  longint n_samples[NUM_DIMMS];

  function new(virtual tq_pwr_if vif, tq_dram_power dram);
    this.vif = vif;
    this.dram = dram;
    foreach (temp_c[d]) begin
      temp_c[d] = ambient_c;
      dimm_filt_w[d] = 0.0;
      steer[d] = 1'b0;
      silent[d] = 1'b0;
      bad[d] = 1'b0;
      last_strobe[d] = -1;
      n_samples[d] = 0;
    end
    vif.temp_valid = 1'b0;
    vif.temp_dimm = 1'b0;
    vif.temp_sample = '0;
    vif.temp_status = '0;
  endfunction

  function void steer_to(int d, real target, real rate_per_kcycle);
    steer[d] = 1'b1;
    target_c[d] = target;
    rate_c_per_cycle[d] = rate_per_kcycle / 1000.0;
  endfunction

  function void step(longint cycle);
    int d;
    real v;

    vif.temp_valid = 1'b0;
    foreach (temp_c[k]) begin
      if (steer[k]) begin
        real diff = target_c[k] - temp_c[k];
        if (diff > rate_c_per_cycle[k]) temp_c[k] += rate_c_per_cycle[k];
        else if (diff < -rate_c_per_cycle[k]) temp_c[k] -= rate_c_per_cycle[k];
        else temp_c[k] = target_c[k];
      end else begin
        real rise = rth_c_per_w * dram.dimm_mw(k) / 1000.0;
        temp_c[k] += (ambient_c + rise - temp_c[k]) / tau_cycles;
      end
    end
    if (!enabled || cycle < next_at) return;
    next_at = cycle + interval;
    d = turn;
    turn = 1 - turn;
    if (silent[d]) return;

    v = (temp_c[d] + noise_c * tq_gauss()) * 16.0;
    vif.temp_valid = 1'b1;
    vif.temp_dimm = d[0];
    vif.temp_sample = TEMP_W'(longint'(v < 0.0 ? v - 0.5 : v + 0.5));
    vif.temp_status = bad[d] ? bad_status : 16'h0;
    if (check != null) check.sample(cycle, d, vif.temp_sample, vif.temp_status);
    last_strobe[d] = cycle;
    n_samples[d]++;
  endfunction
endclass
