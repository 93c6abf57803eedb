// Unit testbench of tq_ref_guard, driving the issue bus directly against ref_guard_model_pkg.
module tb_ref;
  import tq_pkg::*;
  import ref_tb_pkg::*;

  ref_tb_if tb_if ();
  tq_cfg_if cfg_if ();
  tq_issue_if issue_if ();
  tq_telem_if telem_if ();
  tq_ref_if ref_if ();
  tq_rh_if rh_if ();

  tq_ref_guard u_dut (
    .clk     (tb_if.clk),
    .rst_n   (tb_if.rst_n),
    .cfg_if  (cfg_if.unit),
    .issue_if(issue_if.unit),
    .telem_if(telem_if.unit),
    .rh_if   (rh_if.ref_guard),
    .ref_if  (ref_if.ref_guard)
  );

  initial tb_if.clk = 1'b0;
  always #5 tb_if.clk = ~tb_if.clk;

  ref_tb bench;

  initial begin
    int unsigned seed;
    int unsigned checker_failures;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    bench = new(tb_if, cfg_if, issue_if, telem_if, rh_if, ref_if);
    bench.seed = seed;
    bench.run();

    checker_failures = u_dut.u_chk.failures;
    if (bench.mismatches == 0 && bench.tb_errors == 0 && checker_failures == 0) begin
      $display("tb_ref %s mismatches=0 PASS", bench.summary());
      $finish;
    end else begin
      $display("tb_ref %s mismatches=%0d errors=%0d checker=%0d FAIL", bench.summary(),
               bench.mismatches, bench.tb_errors, checker_failures);
      $fatal(1, "tb_ref failed");
    end
  end
endmodule
