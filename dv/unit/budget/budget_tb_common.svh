  // TIMEBASE AS TQ_TIMEBASE BUILDS IT
  int bucket_cycle;
  longint bucket_count;
  bit commit_pending;
  cfg_t pending_cfg;

  task automatic timebase_at_rest();
    bucket_cycle      = 0;
    bucket_count      = 0;
    cfg_if.commit     = 1'b0;
    cfg_if.bucket_end = 1'b0;
    cfg_if.window_end = 1'b0;
    cfg_if.period_end = 1'b0;
    cfg_if.bucket     = '0;
  endtask

  task automatic drive_timebase();
    cfg_if.bucket_end = rst_n && (bucket_cycle == int'(cfg_if.cfg.bucket_len) - 1);
    cfg_if.window_end = cfg_if.bucket_end && (bucket_count % NUM_BUCKETS == NUM_BUCKETS - 1);
    cfg_if.bucket     = 4'(bucket_count % NUM_BUCKETS);
    cfg_if.commit     = cfg_if.bucket_end && commit_pending;
  endtask

  // Called after the falling edge that closes a cycle
  task automatic advance_timebase(bit in_reset);
    started = 1'b1;
    cycle++;
    if (in_reset) begin
      bucket_cycle = 0;
      bucket_count = 0;
    end else if (cfg_if.bucket_end) begin
      bucket_cycle = 0;
      bucket_count++;
      if (commit_pending) begin
        cfg_if.cfg = pending_cfg;
        commit_pending = 1'b0;
        commits++;
      end
    end else begin
      bucket_cycle++;
    end
  endtask

  // A commit lands at the next bucket end, as from tq_csr
  task automatic request_commit(cfg_t next);
    pending_cfg    = next;
    commit_pending = 1'b1;
  endtask

  task automatic quiet(int cycles);
    repeat (cycles) tick();
  endtask

  // Runs until the start of the given cycle of the given bucket
  task automatic run_to(longint bucket, int offset);
    while (!(bucket_count == bucket && bucket_cycle == offset)) tick();
  endtask

  // RANDOM CHOICES
  function automatic int below(int limit);
    return int'($urandom_range(limit - 1));
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // COMPARE
  task automatic mismatch(string name, int expected, int seen);
    mismatches++;
    if (mismatches <= REPORT_LIMIT) begin
      $display("[%0d] %s expected %0d seen %0d", cycle, name, expected, seen);
    end
  endtask

  // A value worked out by hand from the specification
  task automatic expect_value(string label, int seen, int expected);
    checks++;
    if (seen != expected) begin
      tb_errors++;
      $display("[%0d] %s: expected %0d seen %0d", cycle, label, expected, seen);
    end
  endtask

  // The outputs in force against the reference and the checker, once the first cycle has closed
  task automatic score_cycle();
    if (started) begin
      compare();
      checker_fires += checker_flags();
    end
    if (mismatches + checker_fires + tb_errors > FAIL_LIMIT) finish_run();
  endtask

  // SUMMARY
  // The bench's own counts follow the common ones in the summary line
  task automatic report_verdict(string bench, string counts);
    string stats;
    stats = $sformatf("seed=%0d cycles=%0d resets=%0d commits=%0d", seed, cycle, resets, commits);
    stats = {stats, counts};
    if (mismatches == 0 && checker_fires == 0 && tb_errors == 0 && checks > 0) begin
      $display("%s %s checks=%0d mismatches=0 PASS", bench, stats, checks);
      $finish;
    end else begin
      $display("%s %s checks=%0d mismatches=%0d checker=%0d directed=%0d FAIL", bench, stats,
               checks, mismatches, checker_fires, tb_errors);
      $fatal(1, "%s failed", bench);
    end
  endtask
