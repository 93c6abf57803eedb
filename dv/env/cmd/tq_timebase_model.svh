// ACTIVE CONFIGURATION
// Sanitized values as they sit in the active registers. Reset values unless noted.
class tq_active_cfg;
  int mode = 0;
  int bucket_len = 64;
  int est_period = 16384;
  int tfaw = 32, trrd_s = 8, trrd_l = 13;
  int rank_limit[NUM_SUBCH][NUM_RANKS];
  int subch_limit[NUM_SUBCH];
  int chan_limit = 4096;
  int min_share = 8;
  int rd_rate[NUM_SUBCH], rd_depth[NUM_SUBCH];
  int wr_rate[NUM_SUBCH], wr_depth[NUM_SUBCH];
  int ramp_act = 64, ramp_rate = 32;
  int emer_filter = 1;                  // filter length minus one
  int emer_act = 16, emer_rd_rate = 64, emer_wr_rate = 64;
  int starve_bound = 1024;
  int trefi = 1248, postpone = 4, pullin = 4, pullin_timeout = 256;
  int raaimt = 32, raammt = 96, ref_dec = 32;
  int temp_high = 'h550;
  int safe_step = 4;
  int therm_act[THERM_STEPS];
  int therm_rd[THERM_STEPS], therm_wr[THERM_STEPS];
  int safe_budget = 4096, budget_min = 256, budget_max = 'hFFFF;  // mW
  int credit_depth = 16384, budget_step = 16;  // pJ, mW per bucket
  int tenant_map[NUM_REQ_CLASSES];      // tenant of each request class
  int tenant_limit[NUM_TENANTS];
  int rh_hot = 64, rh_gap = 64, rh_burst = 4;

  function new();
    foreach (rank_limit[s, r]) rank_limit[s][r] = 1024;
    foreach (subch_limit[s]) begin
      subch_limit[s] = 2048;
      rd_rate[s] = 512;
      rd_depth[s] = 64;
      wr_rate[s] = 512;
      wr_depth[s] = 64;
    end
    therm_act = '{512, 256, 128, 64};
    therm_rd = '{384, 256, 128, 64};
    therm_wr = '{384, 256, 128, 64};
    foreach (tenant_map[k]) tenant_map[k] = 0;
    foreach (tenant_limit[u]) tenant_limit[u] = 4096;
  endfunction

  function tq_active_cfg copy();
    tq_active_cfg c = new();
    c.mode = mode;
    c.bucket_len = bucket_len;
    c.est_period = est_period;
    c.tfaw = tfaw;
    c.trrd_s = trrd_s;
    c.trrd_l = trrd_l;
    c.rank_limit = rank_limit;
    c.subch_limit = subch_limit;
    c.chan_limit = chan_limit;
    c.min_share = min_share;
    c.rd_rate = rd_rate;
    c.rd_depth = rd_depth;
    c.wr_rate = wr_rate;
    c.wr_depth = wr_depth;
    c.ramp_act = ramp_act;
    c.ramp_rate = ramp_rate;
    c.emer_filter = emer_filter;
    c.emer_act = emer_act;
    c.emer_rd_rate = emer_rd_rate;
    c.emer_wr_rate = emer_wr_rate;
    c.starve_bound = starve_bound;
    c.trefi = trefi;
    c.postpone = postpone;
    c.pullin = pullin;
    c.pullin_timeout = pullin_timeout;
    c.raaimt = raaimt;
    c.raammt = raammt;
    c.ref_dec = ref_dec;
    c.temp_high = temp_high;
    c.safe_step = safe_step;
    c.therm_act = therm_act;
    c.therm_rd = therm_rd;
    c.therm_wr = therm_wr;
    c.safe_budget = safe_budget;
    c.budget_min = budget_min;
    c.budget_max = budget_max;
    c.credit_depth = credit_depth;
    c.budget_step = budget_step;
    c.tenant_map = tenant_map;
    c.tenant_limit = tenant_limit;
    c.rh_hot = rh_hot;
    c.rh_gap = rh_gap;
    c.rh_burst = rh_burst;
    return c;
  endfunction
endclass

// BUCKET TIMEBASE
// Bucket 0 starts in cycle 1, the first with rst_n high. A new BUCKET_LEN applies from the bucket
// that starts after the commit.
class tq_timebase_model;
  int len;
  int pos;          // cycles of the running bucket before this one
  longint bucket;   // buckets since reset

  function new();
    reset();
  endfunction

  function void reset();
    len = 64;
    pos = 0;
    bucket = 0;
  endfunction

  function bit bucket_end();
    return pos + 1 >= len;
  endfunction

  function int index();
    return int'(bucket % longint'(NUM_BUCKETS));
  endfunction

  // End of the cycle, with the length in force for the next bucket
  function void advance(int next_len);
    if (bucket_end()) begin
      bucket++;
      pos = 0;
      len = next_len;
    end else begin
      pos++;
    end
  endfunction
endclass
