// Register, commit and reset tests of tq_top through its APB port.
package tq_reg_test_pkg;
  import tq_pkg::*;
  import tq_apb_pkg::*;

  typedef struct {
    longint    access;
    bit [11:0] addr;
    bit [31:0] data;
  } poll_t;

  class tq_reg_test;

    virtual tq_reg_tb_if tb;
    tq_apb_agent agent;
    tq_reg_model model;
    string       test;
    int          seed;
    int          errors;
    int          checks;

    // BUCKET TIMEBASE
    // Bucket ends fall at bucket_start + k * bucket_len - 1. The delay from the bucket_end
    // cycle to irq_o is learned from the first observed commit and must be 1 or 2.
    longint first_cycle;  // first cycle with rst_n high after the latest reset
    // A read that ends this many cycles after reset sees the units' first updates settled
    localparam int SETTLE_CYCLES = 8;
    longint bucket_start;
    int     bucket_len;
    int     irq_delay = -1;
    bit     timebase_valid;

    bit [31:0] stim[NUM_SHADOW];  // shadow set by word index from 0x100

    function new(virtual tq_reg_tb_if tb, virtual tq_apb_if apb, string test, int seed);
      this.tb = tb;
      this.test = test;
      this.seed = seed;
      agent = new(apb);
      model = new();
    endfunction

    function void fail(string msg);
      errors++;
      $display("ERROR %s seed=%0d cycle=%0d: %s", test, seed, tb.cycle, msg);
    endfunction

    function void check(bit ok, string msg);
      checks++;
      if (!ok) fail(msg);
    endfunction

    // TIMEBASE
    function bit is_bucket_end(longint c);
      return c >= bucket_start && (c - bucket_start + 1) % bucket_len == 0;
    endfunction

    function longint first_end_from(longint c);
      longint k = (c - bucket_start + bucket_len) / bucket_len;
      if (k < 1) k = 1;
      return bucket_start + k * bucket_len - 1;
    endfunction

    // RESET
    task reset_dut(int cycles);
      @(posedge tb.clk);
      tb.rst_n <= 1'b0;
      repeat (cycles) @(posedge tb.clk);
      release_reset();
    endtask

    // Called at a rising edge: the current cycle is the first with rst_n high
    function void release_reset();
      tb.rst_n <= 1'b1;
      first_cycle = tb.cycle;
      bucket_start = tb.cycle;
      bucket_len = 64;
      timebase_valid = 1;
      model.reset();
    endfunction

    // APB ACCESS WITH CHECKS
    function string reg_name(bit [11:0] addr);
      return $sformatf("0x%03h (%s)", addr, model.name(addr));
    endfunction

    // An unprivileged write is refused at once, even in the statistics block
    function void check_wait(bit [11:0] addr, bit is_write, bit unprivileged = 0);
      string kind = is_write ? "write" : "read";
      if (agent.last_aborted || agent.last_timeout || addr[1:0] != 0) return;
      checks++;
      if (model.is_stats(addr) && unprivileged && agent.last_wait != 0)
        fail($sformatf("unprivileged %s %s took %0d wait states", kind, reg_name(addr),
                       agent.last_wait));
      if (model.is_stats(addr) && !unprivileged && agent.last_wait == 0)
        fail($sformatf("%s %s completed with no wait state", kind, reg_name(addr)));
      if (!model.is_stats(addr) && agent.last_wait != 0)
        fail($sformatf("%s %s took %0d wait states", kind, reg_name(addr), agent.last_wait));
    endfunction

    task wr(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, bit [2:0] prot = 3'b001);
      bit err, expected;
      agent.write(addr, data, err, strb, prot);
      expected = model.write(addr, data, strb, prot);
      check_wait(addr, 1, !prot[0]);
      check(err == expected,
            $sformatf("write %s data=0x%08h strb=%b prot=%b at cycle %0d: PSLVERR expected %0d seen %0d",
                      reg_name(addr), data, strb, prot, tb.cycle - 1, expected, err));
    endtask

    // RH_HOT_BANKS of a subchannel as the hint port shows the mask, one count per rank
    function bit [31:0] hot_banks_word(int s);
      bit [31:0] w = 0;
      for (int r = 0; r < NUM_RANKS; r++) w[8*r+:8] = 8'($countones(tb.rh_hot[s][r]));
      return w;
    endfunction

    task rd(bit [11:0] addr, output bit [31:0] data);
      bit err, expected_err;
      bit [31:0] expected, mask;
      agent.read(addr, data, err);
      if (addr >= REG_RH_HOT_BANKS0 && addr < REG_RH_HOT_BANKS0 + 12'(4 * NUM_SUBCH) && addr[1:0] == 0)
        model.set_stat(addr, hot_banks_word((addr - REG_RH_HOT_BANKS0) >> 2));
      expected_err = model.read(addr, expected, mask);
      if (tb.cycle - 1 - first_cycle < SETTLE_CYCLES) mask &= ~tq_reg_model::settling(addr);
      check_wait(addr, 0);
      check(err == expected_err,
            $sformatf("read %s at cycle %0d: PSLVERR expected %0d seen %0d", reg_name(addr),
                      tb.cycle - 1, expected_err, err));
      check(((data ^ expected) & mask) == 0,
            $sformatf("read %s at cycle %0d: expected 0x%08h seen 0x%08h (mask 0x%08h)",
                      reg_name(addr), tb.cycle - 1, expected, data, mask));
    endtask

    task rd_check(bit [11:0] addr);
      bit [31:0] data;
      rd(addr, data);
    endtask

    // Every register outside the statistics block, the ones the hardware updates first
    task check_all();
      rd_check(REG_STATUS);
      rd_check(REG_INT_STATUS);
      foreach (model.order[i])
        if (!model.is_stats(model.order[i])) rd_check(model.order[i]);
    endtask

    task check_active();
      foreach (model.order[i])
        if (model.order[i] >= 12'h500 && model.order[i] <= SHADOW_LAST + ACTIVE_OFFSET)
          rd_check(model.order[i]);
      rd_check(REG_EST_RECIP);
      rd_check(REG_CLAMP_FLAGS0);
      rd_check(REG_CLAMP_FLAGS1);
      rd_check(REG_CLAMP_FLAGS2);
      rd_check(REG_CLAMP_COUNT);
      rd_check(REG_INT_STATUS);
      rd_check(REG_CTRL);
      rd_check(REG_STATUS);
    endtask

    task idle(int cycles);
      repeat (cycles) agent.idle();
    endtask

    task idle_until(longint c);
      while (tb.cycle < c) agent.idle();
    endtask

    // Commit through the agent and bound its latency. The copy cycle is not seen here, so the
    // timebase is lost until the next timed commit.
    task do_commit();
      int cycles;
      int len = model.active_bucket_len();
      void'(model.write(REG_CTRL, 32'h1));
      agent.commit(cycles);
      check(cycles >= 0 && cycles <= 64 + len + 3,
            $sformatf("commit requested at cycle %0d took %0d cycles, BUCKET_LEN %0d allows %0d plus 3 of polling",
                      tb.cycle - cycles - 1, cycles, len, 64 + len));
      model.complete();
      timebase_valid = 0;
    endtask

    // SHADOW SET STIMULUS
    function void stim_from_reset();
      foreach (model.shadow_addrs[i])
        stim[tq_reg_model::ix(model.shadow_addrs[i])] = model.reset_value(model.shadow_addrs[i]);
    endfunction

    function void set_field(bit [11:0] addr, int lsb, int width, int value);
      bit [31:0] m = ((64'h1 << width) - 1) << lsb;
      int i = tq_reg_model::ix(addr);
      stim[i] = (stim[i] & ~m) | ((value << lsb) & m);
    endfunction

    function int get_field(bit [11:0] addr, int lsb, int width);
      return (stim[tq_reg_model::ix(addr)] >> lsb) & ((64'h1 << width) - 1);
    endfunction

    // Writes the whole set, with random data in the undefined bits
    task load_stim();
      foreach (model.shadow_addrs[i]) begin
        bit [11:0] addr = model.shadow_addrs[i];
        bit [31:0] junk = $urandom() & ~model.desc[addr].mask;
        wr(addr, stim[tq_reg_model::ix(addr)] | junk);
      end
    endtask

    // TESTS
    `include "reg_tests.svh"

    // Returns 1 when the test passed
    task run(output bit passed);
      reset_dut(2 + $urandom_range(0, 6));

      case (test)
        "reg_reset": test_reg_reset();
        "reg_access": test_reg_access();
        "reg_sanitize": test_reg_sanitize();
        "reg_commit": test_reg_commit();
        "reg_reset_mid": test_reg_reset_mid();
        "reg_stats": test_reg_stats();
        "reg_credit": test_reg_credit();
        "reg_pool": test_reg_pool();
        default: fail($sformatf("unknown test %s", test));
      endcase
      idle(4);

      checks += tb.reset_checks;
      errors += tb.reset_errors + agent.errors;
      if (agent.errors != 0) $display("ERROR %s seed=%0d: %0d agent errors", test, seed, agent.errors);
      if (checks == 0) fail("no check ran");
      passed = errors == 0;
      if (passed) $display("PASS %s seed=%0d checks=%0d cycles=%0d", test, seed, checks, tb.cycle);
      else $display("FAIL %s seed=%0d errors=%0d checks=%0d cycles=%0d", test, seed, errors, checks,
                    tb.cycle);
    endtask

  endclass

endpackage
