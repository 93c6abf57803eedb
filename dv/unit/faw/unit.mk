UNIT_TESTS += test_faw

FAW_UNIT_FILES  = rtl/pkg/tq_pkg.sv rtl/if/tq_cfg_if.sv rtl/if/tq_issue_if.sv rtl/if/tq_faw_if.sv \
                  -f rtl/faw/faw.f rtl/chk/tq_faw_track_chk.sv rtl/chk/tq_faw_track_bind.sv \
                  $(UNIT_TB_COMMON) dv/unit/faw/faw_ref_pkg.sv dv/unit/faw/tb_faw.sv

# The testbench counts assertion errors itself, so a run goes on to its summary line. The last run
# injects faults on purpose and passes only when the checker reports each of them.
FAW_RUN_ARGS := +verilator+error+limit+1000 +verilator+coverage+file+$(BUILD)/unit_faw/coverage.dat

.PHONY: test_faw lint_faw
test_faw:
	mkdir -p $(BUILD)/unit_faw
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_faw -Mdir $(BUILD)/unit_faw -o sim $(FAW_UNIT_FILES)
	@$(call run_test,test_faw_seed1,$(BUILD)/unit_faw/sim +seed=1 $(FAW_RUN_ARGS))
	@$(call run_test,test_faw_seed2,$(BUILD)/unit_faw/sim +seed=2 $(FAW_RUN_ARGS))
	@$(call run_test,test_faw_seed3,$(BUILD)/unit_faw/sim +seed=3 $(FAW_RUN_ARGS))
	@$(call run_test,test_faw_seed1_inject,$(BUILD)/unit_faw/sim +seed=1 +inject=1 $(FAW_RUN_ARGS))

lint_faw: lint_common
	$(VERILATOR) --lint-only -Wall --top-module tq_faw_track dv/unit/faw/lint.vlt rtl/pkg/tq_pkg.sv \
	  rtl/if/*.sv -f rtl/faw/faw.f rtl/chk/tq_faw_track_chk.sv rtl/chk/tq_faw_track_bind.sv
	$(SLANG) --allow-toplevel-iface-ports --top tq_faw_track rtl/pkg/tq_pkg.sv rtl/if/*.sv \
	  -f rtl/faw/faw.f rtl/chk/tq_faw_track_chk.sv rtl/chk/tq_faw_track_bind.sv
