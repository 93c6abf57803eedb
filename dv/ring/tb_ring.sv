module tb_ring;
  import tq_pkg::*;
  import tq_ring_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  tq_ring_ctl_if ctl (clk);

  virtual tq_ring_if ring_v[NUM_UNITS];
  virtual tq_cfg_if  cfg_v [NUM_UNITS];
  virtual tq_pool_if pool_v[NUM_UNITS];

  logic        out_valid[NUM_UNITS];
  logic [31:0] out_data [NUM_UNITS];

  // TWELVE UNITS
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    tq_cfg_if cfg_if ();
    tq_pool_if pool_if ();
    tq_ring_if ring_if (clk);

    // A hop without register stages is a wire from the unit upstream. A flit still on the stages
    // of a hop that was just made a wire arrives in a cycle the wire is idle.
    assign out_valid[u] = ring_if.out_valid;
    assign out_data[u] = ring_if.out_data;
    assign ring_if.in_valid = (ctl.bypass[u] && out_valid[ctl.upstream[u]]) || ctl.in_valid[u];
    assign ring_if.in_data = (ctl.bypass[u] && out_valid[ctl.upstream[u]]) ? out_data[ctl.upstream[u]] :
                             ctl.in_data[u];

    tq_pool dut (
      .clk         (clk),
      .rst_n       (ctl.rst_n[u]),
      .cfg_if      (cfg_if),
      .pool_if     (pool_if),
      .ring_valid_i(ring_if.in_valid),
      .ring_data_i (ring_if.in_data),
      .ring_valid_o(ring_if.out_valid),
      .ring_data_o (ring_if.out_data)
    );

    initial begin
      ring_v[u] = ring_if;
      cfg_v[u]  = cfg_if;
      pool_v[u] = pool_if;
    end
  end

  // CONSERVATION SUM OF THE MODEL
  a_sum_held :
  assert property (@(posedge clk) disable iff (!ctl.armed)
                   ctl.sum_e + ctl.sum_f <= ctl.sum_base + ctl.allowance)
  else begin
    // Counted rather than stopped, so the test can report the case
    ctl.sva_errors++;
    if (ctl.sva_errors <= 5)
      $display("ASSERTION a_sum_held at %0t: E %0d + F %0d > bases %0d + allowance %0d", $time,
               ctl.sum_e, ctl.sum_f, ctl.sum_base, ctl.allowance);
  end

  initial begin
    string test_name;
    int seed;
    int cycles;
    tq_ring_test test;
    string case_path;
    tq_ring_random random_test;
    tq_ring_b1_disable b1_disable;
    tq_ring_b1_loss b1_loss;
    tq_ring_b2_move b2_move;
    tq_ring_b2_base b2_base;
    tq_ring_master_reset master_reset;
    tq_ring_unit_reset unit_reset;
    tq_ring_lease_restart lease_restart;
    tq_ring_dead_band dead_band;
    tq_ring_full_token full_token;
    tq_ring_expiry_quiet expiry_quiet;
    tq_ring_keep_claim keep_claim;
    tq_ring_case case_test;
    ctl.armed = 1'b0;
    ctl.sva_errors = 0;
    ctl.rst_n = '0;
    ctl.in_valid = '0;
    ctl.bypass = '0;
    foreach (ctl.upstream[u]) ctl.upstream[u] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    if ($test$plusargs("trace")) tq_pool_ref::trace = 1;
    void'($urandom(seed));
    case (test_name)
      "random": begin
        random_test = new("ring_random", seed, cycles);
        test = random_test;
      end
      "b1_disable": begin
        b1_disable = new(seed);
        test = b1_disable;
      end
      "b1_loss": begin
        b1_loss = new(seed);
        test = b1_loss;
      end
      "b2_move": begin
        b2_move = new(seed);
        test = b2_move;
      end
      "b2_base": begin
        b2_base = new(seed);
        test = b2_base;
      end
      "master_reset": begin
        master_reset = new(seed);
        test = master_reset;
      end
      "unit_reset": begin
        unit_reset = new(seed);
        test = unit_reset;
      end
      "lease_restart": begin
        lease_restart = new(seed);
        test = lease_restart;
      end
      "dead_band": begin
        dead_band = new(seed);
        test = dead_band;
      end
      "full_token": begin
        full_token = new(seed);
        test = full_token;
      end
      "expiry_quiet": begin
        expiry_quiet = new(seed);
        test = expiry_quiet;
      end
      "keep_claim": begin
        keep_claim = new(seed);
        test = keep_claim;
      end
      "case": begin
        if (!$value$plusargs("case=%s", case_path)) $fatal(1, "+case=<file> is needed");
        case_test = new(case_path, seed);
        test = case_test;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    #0;
    test.ctl = ctl;
    test.ring_v = ring_v;
    test.cfg_v = cfg_v;
    test.pool_v = pool_v;
    test.run();
    $finish;
  end
endmodule
