`ifndef TQ_REF_GUARD_MODEL_SVH
`define TQ_REF_GUARD_MODEL_SVH

// REFRESH GUARD MODEL
class tq_ref_guard_model;
  localparam int DEBT_MAX = 15;
  localparam int RAA_MAX = (1 << RAA_W) - 1;

  // active configuration, sanitized
  int trefi = 1248, postpone = 4, pullin = 4, pullin_timeout = 256;
  int raaimt = 32, raammt = 96, ref_dec = 32;
  bit hot[NUM_DIMMS];  // above TEMP_HIGH or source lost

  // refresh state per rank
  int debt[NUM_SUBCH][NUM_RANKS];
  int timer[NUM_SUBCH][NUM_RANKS];
  bit in_sr[NUM_SUBCH][NUM_RANKS];
  bit in_sr_next[NUM_SUBCH][NUM_RANKS];
  bit [BANKS_PER_BG-1:0] sb_set[NUM_SUBCH][NUM_RANKS];
  bit req[NUM_SUBCH][NUM_RANKS];
  int age[NUM_SUBCH][NUM_RANKS];
  bit lockout[NUM_SUBCH][NUM_RANKS];

  // rolling activate count per bank, and the flags formed from the count of the cycle before
  int raa[NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  bit block[NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  bit hot_bank[NUM_SUBCH][NUM_RANKS][NUM_BANKS];
  bit rfm[NUM_SUBCH][NUM_RANKS];
  int hot_level = 64;  // H of the running cycle, from the steering model
  bit mmt_reach[NUM_SUBCH][NUM_RANKS];
  int mmt_bank[NUM_SUBCH][NUM_RANKS];

  // decision of the running cycle
  int pay[NUM_SUBCH][NUM_RANKS];
  bit stall[NUM_SUBCH][NUM_RANKS];
  bit sre_seen[NUM_SUBCH][NUM_RANKS];
  int bank_op[NUM_SUBCH][NUM_RANKS][NUM_BANKS];  // 0 none, else the row of the RAA table

  // statistics
  longint ticks, pays, raised, timeouts;

  function new();
    reset();
  endfunction

  // Registers return to their reset values with the block
  function void reset();
    trefi = 1248;
    postpone = 4;
    pullin = 4;
    pullin_timeout = 256;
    raaimt = 32;
    raammt = 96;
    ref_dec = 32;
    foreach (debt[s, r]) begin
      debt[s][r] = 4;
      timer[s][r] = 0;
      in_sr[s][r] = 1'b0;
      in_sr_next[s][r] = 1'b0;
      sb_set[s][r] = '0;
      req[s][r] = 1'b0;
      age[s][r] = 0;
      lockout[s][r] = 1'b0;
    end
    hot_level = 64;
    foreach (raa[s, r, b]) begin
      raa[s][r][b] = 96;
      block[s][r][b] = 1'b0;
    end
    form_flags();
    foreach (mmt_reach[s, r]) begin
      mmt_reach[s][r] = 1'b0;
      mmt_bank[s][r] = 0;
    end
    foreach (hot[d]) hot[d] = 1'b1;
    clear_cycle();
  endfunction

  function void clear_cycle();
    foreach (pay[s, r]) begin
      pay[s][r] = 0;
      stall[s][r] = 1'b0;
      sre_seen[s][r] = 1'b0;
    end
    foreach (bank_op[s, r, b]) bank_op[s][r][b] = 0;
  endfunction

  // Hot DIMM from the telemetry of the cycle; temperatures are signed 1/16 degree
  function void set_temperature(int d, bit lost, int raw, int temp_high);
    hot[d] = lost || raw > temp_high;
  endfunction

  function int interval(int r);
    return hot[r / RANKS_PER_DIMM] ? trefi >> 1 : trefi;
  endfunction

  // RAA FLAGS
  // Formed from the counts before the updates of the cycle, with the thresholds of the cycle, so
  // they are one cycle late. The block rises on a bank go to mmt_reach, lowest bank first.
  function void form_flags();
    foreach (rfm[s, r]) begin
      rfm[s][r] = 1'b0;
      mmt_reach[s][r] = 1'b0;
      mmt_bank[s][r] = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bit blocked = raa[s][r][b] >= raammt;
        if (blocked && !block[s][r][b] && !mmt_reach[s][r]) begin
          mmt_reach[s][r] = 1'b1;
          mmt_bank[s][r] = b;
        end
        block[s][r][b] = blocked;
        hot_bank[s][r][b] = raa[s][r][b] >= hot_level;
        rfm[s][r] |= raa[s][r][b] >= raaimt;
      end
    end
  endfunction

  function int hot_count(int s, int r);
    int n = 0;
    for (int b = 0; b < NUM_BANKS; b++) n += hot_bank[s][r][b];
    return n;
  endfunction

  // PERMITS
  // Only the urgent flag exempts reads and writes. The pull-in request is a hint and exempts nothing.
  function void fill(int s, tq_permits p);
    for (int r = 0; r < NUM_RANKS; r++) begin
      p.urgent[r] = urgent(s, r);
      for (int b = 0; b < NUM_BANKS; b++) begin
        p.raa_block[r][b] = block[s][r][b];
        p.hot[r][b] = hot_bank[s][r][b];
      end
    end
  endfunction

  // ISSUE BUS, LANE 0 FIRST
  function void passed(int s, cmd_class_e cls, int rank, int bg, int ba);
    int row;
    case (cls)
      CLS_ACT: row = 5;
      CLS_RFM_AB, CLS_RFM_SB: row = 4;
      CLS_REF_AB, CLS_REF_SB: row = 3;
      default: row = 0;
    endcase

    // refresh payment
    if (cls == CLS_REF_AB) begin
      pay[s][rank]++;
      sb_set[s][rank] = '0;
    end else if (cls == CLS_REF_SB) begin
      sb_set[s][rank][ba] = 1'b1;
      if (sb_set[s][rank] == '1) begin
        pay[s][rank]++;
        sb_set[s][rank] = '0;
      end
    end

    // self-refresh
    if (cls == CLS_SRE) begin
      in_sr_next[s][rank] = 1'b1;
      sre_seen[s][rank] = 1'b1;
    end else if (cls == CLS_EXIT) begin
      in_sr_next[s][rank] = 1'b0;
    end

    // RAA row; the highest row of the table wins on a bank
    if (row == 0) return;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bit hit;
      if (cls == CLS_ACT) hit = b == 4 * bg + ba;
      else if (cls inside {CLS_REF_AB, CLS_RFM_AB}) hit = 1'b1;
      else hit = b % BANKS_PER_BG == ba;
      if (hit && (bank_op[s][rank][b] == 0 || row > bank_op[s][rank][b])) bank_op[s][rank][b] = row;
    end
  endfunction

  function void stalled(int s, int rank);
    stall[s][rank] = 1'b1;
  endfunction

  // NEXT CYCLE
  function void end_cycle();
    foreach (debt[s, r]) begin
      bit tick = !in_sr[s][r] && timer[s][r] + 1 >= interval(r);
      int up = tick ? 1 : 0;
      int raw = debt[s][r] + up - pay[s][r];
      int old_debt = debt[s][r];

      // pull-in request, from the debt before the update
      if (pay[s][r] >= 1) begin
        req[s][r] = 1'b0;
        age[s][r] = 0;
        lockout[s][r] = 1'b0;
      end else if (req[s][r] && age[s][r] >= pullin_timeout) begin
        req[s][r] = 1'b0;
        age[s][r] = 0;
        lockout[s][r] = 1'b1;
        timeouts++;
      end else if (req[s][r]) begin
        age[s][r]++;
      end else if (stall[s][r] && old_debt >= 1 && !lockout[s][r]) begin
        req[s][r] = 1'b1;
        age[s][r] = 1;
        raised++;
      end else if (lockout[s][r] && tick) begin
        lockout[s][r] = 1'b0;
      end

      // debt
      if (raw > DEBT_MAX) debt[s][r] = DEBT_MAX;
      else if (raw < -pullin && pay[s][r] > up) debt[s][r] = old_debt < -pullin ? old_debt : -pullin;
      else debt[s][r] = raw;
      if (tick) ticks++;
      pays += pay[s][r];

      if (tick || in_sr[s][r] || sre_seen[s][r]) timer[s][r] = 0;
      else timer[s][r]++;
      in_sr[s][r] = in_sr_next[s][r];
    end

    form_flags();
    foreach (raa[s, r, b]) begin
      case (bank_op[s][r][b])
        5: if (raa[s][r][b] < RAA_MAX) raa[s][r][b]++;
        4: raa[s][r][b] = raa[s][r][b] > raaimt ? raa[s][r][b] - raaimt : 0;
        3: raa[s][r][b] = raa[s][r][b] > ref_dec ? raa[s][r][b] - ref_dec : 0;
        default: ;
      endcase
    end

    clear_cycle();
  endfunction

  // HINTS
  function bit urgent(int s, int r);
    return debt[s][r] >= postpone;
  endfunction

  function bit pullin_req(int s, int r);
    return req[s][r];
  endfunction

  function bit rfm_req(int s, int r);
    return rfm[s][r];
  endfunction
endclass

`endif
