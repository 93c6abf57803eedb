// Unit testbench of tq_stats for the steering counters, readouts, flag, cause and log entries.
`include "tq_tb_idle.svh"

module tb_stats;
  timeunit 1ns; timeprecision 1ps;

  import tq_pkg::*;
  import tq_tb_pkg::*;

  localparam int CYCLE_LIMIT = 400_000;
  localparam int RANK_SLOTS = 4;
  localparam int LOG_DEPTH = 64;
  localparam int CODE_MMT = 10;
  localparam bit [NUM_INT-1:0] QUIET_CAUSES_MASK = (NUM_INT'(1) << INT_RH_MMT) |
      (NUM_INT'(1) << INT_COUNTER_WRAP) | (NUM_INT'(1) << INT_LOG_OVERFLOW);

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n;

  always #1.5625 clk = ~clk;

  tq_cfg_if cfg_if ();
  tq_cand_if cand_if ();
  tq_issue_if issue_if ();
  tq_ref_if ref_if ();
  tq_telem_if telem_if ();
  tq_energy_if energy_if ();
  tq_therm_if therm_if ();
  tq_loop_if loop_if ();
  tq_ecredit_if ecredit_if ();
  tq_pool_if pool_if ();
  tq_tenant_if tenant_if ();
  tq_rh_if rh_if ();
  tq_regbus_if stats_bus ();

  tq_stats dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_if    (cfg_if.unit),
      .cand_if   (cand_if.stats),
      .issue_if  (issue_if.unit),
      .ref_if    (ref_if.unit),
      .telem_if  (telem_if.unit),
      .energy_if (energy_if.unit),
      .therm_if  (therm_if.unit),
      .loop_if   (loop_if.unit),
      .ecredit_if(ecredit_if.unit),
      .pool_if   (pool_if.stats),
      .tenant_if (tenant_if.stats),
      .rh_if     (rh_if.stats),
      .stats_bus (stats_bus.target)
  );

  // BOOKKEEPING
  int seed;
  int unsigned errors = 0;
  int checks = 0;
  int cycle = 0;
  string phase = "setup";

  function automatic void fail(string msg);
    if (report(errors, 40)) $display("ERROR cycle %0d [%s]: %s", cycle, phase, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // INPUTS HELD IDLE
  // Only the steering inputs and the candidates' outcomes move in this bench.
  initial begin
    `TQ_TB_IDLE_CFG(cfg_if)
    `TQ_TB_IDLE_ISSUE(issue_if)
    `TQ_TB_IDLE_REF(ref_if)
    `TQ_TB_IDLE_TELEM(telem_if)
    `TQ_TB_IDLE_THERM(therm_if)
    cand_if.cand      = '0;
    cand_if.demand_act = '0;
    cand_if.demand_tenant = '0;
    energy_if.est_valid = 1'b0;
    energy_if.est_mw  = '0;
    energy_if.est_cmd_mw = '0;
    loop_if.budget    = '0;
    loop_if.in_force  = 1'b0;
    loop_if.safe      = 1'b0;
    loop_if.update    = 1'b0;
    ecredit_if.in_force = 1'b0;
    ecredit_if.refill = '0;
    ecredit_if.level  = '0;
    pool_if.events    = '0;
    pool_if.state     = '0;
    tenant_if.sum     = '0;
    tenant_if.reached = '0;
  end

  // STEERING STIMULUS
  // Probabilities in percent, set by the phases
  int p_steered = 0;
  int p_dropped = 0;
  int p_raa = 0;
  int p_mmt = 0;
  int p_in_force = 50;
  int mmt_spacing = 0;
  outcome_e OTHER_OUTCOMES[] = '{OUT_NONE, OUT_PASS, OUT_PASS_FORCED, OUT_HELD, OUT_ORDER, OUT_WIDTH,
                                 OUT_TIMING, OUT_THROTTLE, OUT_RESET};  // cycles between two RAAMMT rises of one rank, 0 for none
  int last_mmt[NUM_SUBCH][NUM_RANKS];

  function automatic logic [NUM_BANKS-1:0] random_mask();
    logic [NUM_BANKS-1:0] m;
    case ($urandom_range(5, 0))
      0: m = '0;
      1: m = '1;
      default: begin
        for (int b = 0; b < NUM_BANKS; b++) m[b] = ($urandom_range(99, 0) < 40);
      end
    endcase
    return m;
  endfunction

  task automatic drive_steering();
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        issue_if.steered[s][r] = ($urandom_range(99, 0) < p_steered);
        rh_if.dropped[s][r]    = ($urandom_range(99, 0) < p_dropped);
        ref_if.hot[s][r]       = random_mask();
        ref_if.mmt_bank[s][r]  = BANK_W'($urandom());
        ref_if.mmt_reach[s][r] = 1'b0;
        if ($urandom_range(99, 0) < p_mmt &&
            (mmt_spacing == 0 || cycle - last_mmt[s][r] >= mmt_spacing)) begin
          ref_if.mmt_reach[s][r] = 1'b1;
          last_mmt[s][r] = cycle;
        end
      end
      for (int c = 0; c < NUM_CAND; c++) begin
        issue_if.outcome[s][c] = OTHER_OUTCOMES[$urandom_range(OTHER_OUTCOMES.size() - 1, 0)];
        if ($urandom_range(99, 0) < p_raa) issue_if.outcome[s][c] = OUT_RAA;
      end
    end
    rh_if.in_force  = ($urandom_range(99, 0) < p_in_force);
    rh_if.hot_level = RAA_W'($urandom());
    rh_if.gap       = RH_GAP_W'($urandom());
    cand_if.now     = STAMP_W'(8 * cycle + 'h100);
  endtask

  // REFERENCE
  // State held during the current cycle; every cycle is folded in at the next rising edge.
  bit [31:0] count[bit [11:0]];
  bit flag;
  bit flag_seen;
  bit wrap_prev;
  bit mmt_prev;
  bit [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] hot_prev;
  int wraps = 0;

  function automatic bit [11:0] withheld_addr(int s, int r);
    return REG_RH_WITHHELD0 + 12'(4 * (RANK_SLOTS * s + r));
  endfunction

  function automatic void reference_reset();
    count.delete();
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) count[withheld_addr(s, r)] = 0;
      count[REG_RAA_LEFT_OUT0+12'(4*s)] = 0;
    end
    count[REG_RH_DROPPED] = 0;
    flag      = 0;
    flag_seen = 0;
    wrap_prev = 0;
    mmt_prev  = 0;
    hot_prev  = '0;
  endfunction

  function automatic bit [31:0] hot_word(int s);
    bit [31:0] w = '0;
    for (int r = 0; r < NUM_RANKS; r++) w[8*r+:8] = 8'($countones(hot_prev[s][r]));
    return w;
  endfunction

  function automatic bit [31:0] force_word();
    return {rh_if.in_force, 6'b0, rh_if.hot_level, rh_if.gap};
  endfunction

  function automatic bit is_counter(bit [11:0] addr);
    return count.exists(addr);
  endfunction

  // Register words of the steering block that exist in this build
  function automatic bit mapped(bit [11:0] addr);
    if (addr[1:0] != 0) return 0;
    if (addr >= REG_RH_WITHHELD0 && addr < REG_RH_WITHHELD0 + 12'h20) return 1;
    return addr inside {REG_RH_DROPPED, REG_RAA_LEFT_OUT0, REG_RAA_LEFT_OUT0 + 12'h4,
                        REG_RH_HOT_BANKS0, REG_RH_HOT_BANKS0 + 12'h4, REG_RH_STATUS, REG_RH_FORCE,
                        REG_LOG_STATUS, REG_LOG_INDEX, REG_LOG_DATA_LO, REG_LOG_DATA_HI};
  endfunction

  function automatic bit read_only(bit [11:0] addr);
    return addr inside {REG_RH_HOT_BANKS0, REG_RH_HOT_BANKS0 + 12'h4, REG_RH_FORCE,
                        REG_LOG_DATA_LO, REG_LOG_DATA_HI};
  endfunction

  // Expected read data in the serve cycle, from the state held in it
  function automatic bit [31:0] expected_read(bit [11:0] addr);
    if (is_counter(addr)) return count[addr];
    if (addr >= REG_RH_WITHHELD0 && addr < REG_RH_WITHHELD0 + 12'h20) return 0;  // absent slot
    if (addr == REG_RH_HOT_BANKS0) return hot_word(0);
    if (addr == REG_RH_HOT_BANKS0 + 12'h4) return hot_word(1);
    if (addr == REG_RH_STATUS) return 32'(flag);
    if (addr == REG_RH_FORCE) return force_word();
    return 0;
  endfunction

  // BUS OPERATIONS
  typedef struct {
    bit        write;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit [3:0]  strb;
    bit        compare;  // compare the read data with the reference
  } op_t;

  op_t       ops[$];
  bit [31:0] results[$];
  bit        busy = 0;
  int        serve_cycle = -1;
  op_t       current;

  function automatic bit [31:0] byte_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // One rising edge: the cycle that just ended is folded into the reference and the registered
  // outputs are compared, then the inputs of the next cycle are driven.
  always @(posedge clk) begin
    #0.2;
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      $display("tb_stats seed %0d: FAIL (cycle limit reached in %s)", seed, phase);
      $fatal(1, "cycle limit");
    end
    if (!rst_n) begin
      reference_reset();
      busy = 0;
      serve_cycle = -1;
      stats_bus.req = 1'b0;
      drive_steering();
    end else begin
      bit [31:0] expected;
      bit        wrapped;
      bit        mmt_event;
      bit        clear;
      bit        answered;
      bit        error_expected;
      bit [32:0] sum;
      int        raa;

      // Response of a serve cycle that just ended. The next request waits a cycle, until the unit
      // has dropped its busy flag.
      clear = 0;
      answered = 0;
      if (busy && serve_cycle == cycle - 1) begin
        error_expected = !mapped(current.addr) || (current.write && read_only(current.addr));
        expected = (current.write || error_expected) ? 32'h0 : expected_read(current.addr);
        check(stats_bus.ack, $sformatf("no acknowledge of 0x%03h", current.addr));
        check(stats_bus.error == error_expected, $sformatf(
              "error %0b (expected %0b, ack %0b) at 0x%03h %s", stats_bus.error, error_expected, stats_bus.ack, current.addr,
              current.write ? "write" : "read"));
        if (current.compare) begin
          check(stats_bus.rdata == expected, $sformatf(
                "read 0x%03h gave 0x%08h, expected 0x%08h", current.addr, stats_bus.rdata,
                expected));
        end
        if (!current.write) results.push_back(stats_bus.rdata);
        if (current.write && !error_expected && is_counter(current.addr)) begin
          count[current.addr] = (count[current.addr] & ~byte_mask(current.strb)) |
                                (current.wdata & byte_mask(current.strb));
        end
        if (current.write && current.addr == REG_RH_STATUS && current.strb[0] && current.wdata[0])
          clear = 1;
        busy = 0;
        answered = 1;
      end else begin
        check(!stats_bus.ack, "acknowledge without a request");
      end

      // Counters of the cycle that ended
      wrapped = 0;
      // Locals of this block are static, so each is assigned before use
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          sum = 33'(count[withheld_addr(s, r)]) + 33'(issue_if.steered[s][r]);
          count[withheld_addr(s, r)] = sum[31:0];
          wrapped |= sum[32];
        end
        raa = 0;
        for (int c = 0; c < NUM_CAND; c++) raa += int'(issue_if.outcome[s][c] == OUT_RAA);
        sum = 33'(count[REG_RAA_LEFT_OUT0+12'(4*s)]) + 33'(raa);
        count[REG_RAA_LEFT_OUT0+12'(4*s)] = sum[31:0];
        wrapped |= sum[32];
      end
      sum = 33'(count[REG_RH_DROPPED]) + 33'($countones(rh_if.dropped));
      count[REG_RH_DROPPED] = sum[31:0];
      wrapped |= sum[32];
      wraps += wrapped;

      // Flag and causes: an event of this cycle raises RH_MMT now and sets the flag a cycle later
      mmt_event = rh_if.in_force && (ref_if.mmt_reach != '0);
      check(stats_bus.irq_cause[INT_RH_MMT] == mmt_event, $sformatf(
            "RH_MMT cause %0b, expected %0b", stats_bus.irq_cause[INT_RH_MMT], mmt_event));
      check(stats_bus.irq_cause[INT_COUNTER_WRAP] == wrap_prev, $sformatf(
            "COUNTER_WRAP cause %0b, expected %0b", stats_bus.irq_cause[INT_COUNTER_WRAP],
            wrap_prev));
      // LOG_OVERFLOW is left out, because the random rises fill the log
      check((stats_bus.irq_cause & ~QUIET_CAUSES_MASK) == '0, $sformatf(
            "cause 0x%04h from an idle source", stats_bus.irq_cause));
      flag      = (flag && !clear) || flag_seen;
      flag_seen = mmt_event;
      wrap_prev = wrapped;
      hot_prev  = ref_if.hot;

      // Next cycle
      drive_steering();
      stats_bus.req = 1'b0;
      if (!busy && !answered && ops.size() > 0) begin
        current = ops.pop_front();
        stats_bus.req   = 1'b1;
        stats_bus.write = current.write;
        stats_bus.addr  = current.addr;
        stats_bus.wdata = current.wdata;
        stats_bus.strb  = current.strb;
        busy = 1;
        serve_cycle = cycle + 1;
      end
    end
  end

  // TEST STEPS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_ops();
    while (ops.size() > 0 || busy) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic queue_read(bit [11:0] addr, bit compare = 1);
    ops.push_back('{0, addr, 32'h0, 4'h0, compare});
  endtask

  task automatic queue_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    ops.push_back('{1, addr, data, strb, 0});
  endtask

  function automatic bit [11:0] random_steering_addr();
    bit [11:0] addrs[$];
    for (int i = 0; i < 2 * RANK_SLOTS; i++) addrs.push_back(REG_RH_WITHHELD0 + 12'(4 * i));
    addrs.push_back(REG_RH_DROPPED);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      addrs.push_back(REG_RAA_LEFT_OUT0 + 12'(4 * s));
      addrs.push_back(REG_RH_HOT_BANKS0 + 12'(4 * s));
    end
    addrs.push_back(REG_RH_STATUS);
    addrs.push_back(REG_RH_FORCE);
    return addrs[$urandom_range(addrs.size() - 1, 0)];
  endfunction

  task automatic apply_reset();
    @(posedge clk);
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  // Reset values of the block, with the steering outputs of a unit out of force
  task automatic test_reset_values();
    phase = "reset values";
    p_steered = 0;
    p_dropped = 0;
    p_raa = 0;
    p_mmt = 0;
    p_in_force = 0;
    apply_reset();
    for (int i = 0; i < 2 * RANK_SLOTS; i++) queue_read(REG_RH_WITHHELD0 + 12'(4 * i));
    queue_read(REG_RH_DROPPED);
    queue_read(REG_RAA_LEFT_OUT0);
    queue_read(REG_RAA_LEFT_OUT0 + 12'h4);
    queue_read(REG_RH_STATUS);
    wait_ops();
    foreach (results[i]) check(results[i] == 0, $sformatf("reset read %0d gave 0x%08h", i, results[i]));
    results.delete();
  endtask

  // Random events with random reads and strobed loads of every steering register
  task automatic test_random_access(int accesses);
    phase = "counters and readouts";
    p_steered = 30;
    p_dropped = 25;
    p_raa = 35;
    p_mmt = 2;
    p_in_force = 50;
    mmt_spacing = 0;
    for (int n = 0; n < accesses; n++) begin
      bit [11:0] addr = random_steering_addr();
      case ($urandom_range(9, 0))
        0, 1: queue_write(addr, $urandom(), 4'($urandom()));
        2: queue_write(addr, 32'hFFFF_FFFF);
        default: queue_read(addr);
      endcase
      if ($urandom_range(3, 0) == 0) queue_read(addr);
      wait_ops();
      wait_cycles($urandom_range(3, 0));
    end
    results.delete();
  endtask

  // Holes and refused writes around the steering registers
  task automatic test_errors();
    bit [11:0] addrs[] = '{12'h944, 12'h95C, 12'h99C, 12'h9A0, 12'hBFC, 12'h961, 12'h98E};
    phase = "errors";
    foreach (addrs[i]) begin
      queue_read(addrs[i]);
      queue_write(addrs[i], 32'hFFFF_FFFF);
    end
    queue_write(REG_RH_HOT_BANKS0, 32'hFFFF_FFFF);
    queue_write(REG_RH_HOT_BANKS0 + 12'h4, 32'h0);
    queue_write(REG_RH_FORCE, 32'hFFFF_FFFF);
    for (int s = 0; s < NUM_SUBCH; s++) queue_read(REG_RH_HOT_BANKS0 + 12'(4 * s));
    queue_read(REG_RH_FORCE);
    wait_ops();
    results.delete();
  endtask

  // Counters loaded just below 2^32 wrap under events and raise COUNTER_WRAP
  task automatic test_wrap();
    int wraps_before;
    phase = "wrap";
    p_steered = 0;
    p_dropped = 0;
    p_raa = 0;
    wait_cycles(2);
    for (int i = 0; i < 2 * RANK_SLOTS; i++) queue_write(REG_RH_WITHHELD0 + 12'(4 * i), 32'hFFFF_FFFE);
    queue_write(REG_RH_DROPPED, 32'hFFFF_FFF0);
    queue_write(REG_RAA_LEFT_OUT0, 32'hFFFF_FFFC);
    queue_write(REG_RAA_LEFT_OUT0 + 12'h4, 32'hFFFF_FFFD);
    wait_ops();
    wraps_before = wraps;
    p_steered = 50;
    p_dropped = 50;
    p_raa = 50;
    wait_cycles(40);
    p_steered = 0;
    p_dropped = 0;
    p_raa = 0;
    wait_cycles(2);
    for (int i = 0; i < 2 * RANK_SLOTS; i++) queue_read(REG_RH_WITHHELD0 + 12'(4 * i));
    queue_read(REG_RH_DROPPED);
    queue_read(REG_RAA_LEFT_OUT0);
    queue_read(REG_RAA_LEFT_OUT0 + 12'h4);
    wait_ops();
    check(wraps - wraps_before >= 3, $sformatf("only %0d cycles wrapped a counter", wraps - wraps_before));
    results.delete();
  endtask

  // MMT_REACHED: set only under steering, cleared by a write of 1, kept when set in that cycle
  task automatic test_flag();
    phase = "MMT_REACHED";
    p_mmt = 0;
    p_in_force = 0;
    wait_cycles(4);
    queue_write(REG_RH_STATUS, 32'h1);
    queue_read(REG_RH_STATUS);
    wait_ops();
    check(results.pop_back() == 0, "MMT_REACHED not cleared");

    // Rises out of force leave the flag clear
    p_mmt = 30;
    wait_cycles(50);
    p_mmt = 0;
    queue_read(REG_RH_STATUS);
    wait_ops();
    check(results.pop_back() == 0, "MMT_REACHED set by a rise out of force");

    // Rises under steering set it; writes of 0 or without the low strobe keep it
    p_mmt = 5;
    p_in_force = 100;
    wait_cycles(60);
    p_mmt = 0;
    p_in_force = 50;
    wait_cycles(3);
    queue_write(REG_RH_STATUS, 32'hFFFF_FFFE);
    queue_write(REG_RH_STATUS, 32'hFFFF_FFFF, 4'b1110);
    queue_read(REG_RH_STATUS);
    wait_ops();
    check(results.pop_back() == 1, "MMT_REACHED not set under steering or lost to a write");

    // Clears racing with rises
    p_mmt = 20;
    p_in_force = 60;
    repeat (200) begin
      queue_write(REG_RH_STATUS, $urandom(), 4'($urandom()));
      queue_read(REG_RH_STATUS);
      wait_ops();
    end
    p_mmt = 0;
    results.delete();
  endtask

  // EVENT LOG
  typedef struct {
    int time_value;
    int arg;
    int value;
  } entry_t;

  entry_t expected_entries[$];
  bit     log_open = 0;

  // Expected code-10 entries from the rises of each cycle
  always @(posedge clk) begin
    if (rst_n && log_open && rh_if.in_force) begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (ref_if.mmt_reach[s][r]) begin
            expected_entries.push_back('{int'(cand_if.now), RANK_SLOTS * s + r,
                                         int'(ref_if.mmt_bank[s][r])});
          end
        end
      end
    end
  end

  task automatic test_log();
    bit [31:0] status;
    int entries;
    int matched = 0;
    entry_t seen[$];
    phase = "event log";
    p_mmt = 0;
    wait_cycles(12);
    queue_write(REG_LOG_STATUS, 32'h0, 4'h1);
    wait_ops();
    expected_entries.delete();
    log_open = 1;
    p_mmt = 3;
    p_in_force = 50;
    mmt_spacing = 12;
    while (expected_entries.size() < 40) @(posedge clk);
    log_open = 0;
    p_mmt = 0;
    wait_cycles(20);

    results.delete();
    queue_read(REG_LOG_STATUS, 0);
    wait_ops();
    status = results.pop_back();
    entries = int'(status[6:0]);
    check(!status[8], "log overflow with spaced rises");
    check(entries == expected_entries.size(), $sformatf(
          "log holds %0d entries, expected %0d", entries, expected_entries.size()));
    for (int i = 0; i < entries && i < LOG_DEPTH; i++) begin
      queue_write(REG_LOG_INDEX, i);
      queue_read(REG_LOG_DATA_LO, 0);
      queue_read(REG_LOG_DATA_HI, 0);
    end
    wait_ops();
    for (int i = 0; i + 1 < results.size(); i += 2) begin
      bit [31:0] lo = results[i];
      bit [31:0] hi = results[i+1];
      check(hi[7:0] == CODE_MMT, $sformatf("log entry %0d has code %0d", i / 2, hi[7:0]));
      seen.push_back('{int'(lo), int'(hi[15:8]), int'(hi[31:16])});
    end
    results.delete();

    // Entries of one cycle may be written in any order, so they are matched by content
    foreach (expected_entries[i]) begin
      int found = -1;
      foreach (seen[j]) begin
        if (found < 0 && seen[j] == expected_entries[i]) found = j;
      end
      check(found >= 0, $sformatf(
            "no log entry for time 0x%08h argument %0d bank %0d", expected_entries[i].time_value,
            expected_entries[i].arg, expected_entries[i].value));
      if (found >= 0) begin
        seen.delete(found);
        matched++;
      end
    end
    check(seen.size() == 0, $sformatf("%0d log entries not expected", seen.size()));
    check(matched >= 40, $sformatf("only %0d log entries matched", matched));
    mmt_spacing = 0;
  endtask

  // A second rise of a rank before its pending entry is written is lost and sets OVERFLOW
  task automatic test_log_overflow();
    bit [31:0] status;
    phase = "event log overflow";
    p_mmt = 0;
    wait_cycles(12);
    queue_write(REG_LOG_STATUS, 32'h0, 4'h1);
    wait_ops();
    p_in_force = 100;
    p_mmt = 100;
    wait_cycles(3);
    p_mmt = 0;
    p_in_force = 50;
    wait_cycles(30);
    results.delete();
    queue_read(REG_LOG_STATUS, 0);
    wait_ops();
    status = results.pop_back();
    check(status[8], "no overflow after rises of every rank in three cycles");
    check(int'(status[6:0]) >= NUM_RANKS_TOTAL && int'(status[6:0]) < 3 * NUM_RANKS_TOTAL,
          $sformatf("log holds %0d entries after three cycles of rises", status[6:0]));
    results.delete();
  endtask

  initial begin
    int accesses;
    bit pass;
    seed = seed_from_args();
    accesses = count_from_args("accesses", 3000);
    foreach (last_mmt[s, r]) last_mmt[s][r] = -1000;
    rst_n = 1'b0;
    stats_bus.req = 1'b0;
    stats_bus.write = 1'b0;
    stats_bus.addr = '0;
    stats_bus.wdata = '0;
    stats_bus.strb = '0;
    wait_cycles(5);
    rst_n = 1'b1;

    test_reset_values();
    test_errors();
    test_random_access(accesses);
    test_wrap();
    test_flag();
    test_log();
    test_log_overflow();
    test_random_access(accesses / 4);
    wait_cycles(4);

    phase = "end";
    $display("tb_stats seed %0d: %0d checks, %0d cycles, %0d cycles with a wrap, %0d errors", seed,
             checks, cycle, wraps, errors);
    pass = errors == 0 && checks > 0;
    $display("tb_stats seed %0d: %s", seed, pass ? "PASS" : "FAIL");
    end_run(pass, "tb_stats");
  end

endmodule
