// Unit testbench of tq_ref_guard, driving the issue bus directly against ref_guard_model_pkg.
module tb_ref;
  import tq_pkg::*;
  import ref_tb_pkg::*;
  import tq_tb_pkg::*;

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

  tq_tb_clock u_clock (.clk(tb_if.clk));

  ref_tb bench;

  initial begin
    int unsigned seed;
    int unsigned checker_failures;
    bit          pass;
    seed = seed_from_args();
    bench = new(tb_if, cfg_if, issue_if, telem_if, rh_if, ref_if);
    bench.seed = seed;
    bench.run();

    checker_failures = u_dut.u_chk.failures;
    pass = bench.mismatches == 0 && bench.tb_errors == 0 && checker_failures == 0;
    if (pass) $display("tb_ref %s mismatches=0 PASS", bench.summary());
    else
      $display("tb_ref %s mismatches=%0d errors=%0d checker=%0d FAIL", bench.summary(),
               bench.mismatches, bench.tb_errors, checker_failures);
    end_run(pass, "tb_ref");
  end
endmodule
