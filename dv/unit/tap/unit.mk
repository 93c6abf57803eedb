UNIT_TESTS += test_tap test_lib

TAP_BUILD := $(BUILD)/unit_tap
TAP_RTL := rtl/pkg/tq_pkg.sv rtl/if/tq_cfg_if.sv rtl/if/tq_cand_if.sv -f rtl/tap/tap.f
TAP_CHK := rtl/chk/tq_cmd_tap_chk.sv rtl/chk/tq_cmd_tap_bind.sv
LIB_RTL := -f rtl/lib/lib.f

# The testbench counts checker failures itself, so a run goes on to its summary line. The inject
# run forces faults onto the candidate records and passes only when the checker reports each one.
TAP_RUN_ARGS := +verilator+error+limit+1000 +verilator+coverage+file+$(TAP_BUILD)/coverage.dat

.PHONY: test_tap test_lib test_tap_wrap lint_tap
test_tap:
	mkdir -p $(TAP_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_tap -Mdir $(TAP_BUILD) -o sim $(TAP_RTL) $(TAP_CHK) \
	  $(UNIT_TB_COMMON) dv/unit/tap/tb_tap.sv
	@$(call run_test,test_tap_seed1,$(TAP_BUILD)/sim +seed=1 $(TAP_RUN_ARGS))
	@$(call run_test,test_tap_seed2,$(TAP_BUILD)/sim +seed=2 $(TAP_RUN_ARGS))
	@$(call run_test,test_tap_seed3,$(TAP_BUILD)/sim +seed=3 $(TAP_RUN_ARGS))
	@$(call run_test,test_tap_seed1_inject,$(TAP_BUILD)/sim +seed=1 +inject=1 $(TAP_RUN_ARGS))

test_lib:
	mkdir -p $(TAP_BUILD)/lib
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_lib -Mdir $(TAP_BUILD)/lib -o sim $(LIB_RTL) \
	  $(UNIT_TB_COMMON) dv/unit/tap/tb_lib.sv
	@$(call run_test,test_lib_seed1,$(TAP_BUILD)/lib/sim +seed=1 $(TAP_RUN_ARGS))
	@$(call run_test,test_lib_seed2,$(TAP_BUILD)/lib/sim +seed=2 $(TAP_RUN_ARGS))

# Crosses the wrap of the 32-bit DRAM-clock time after 2^29 cycles, which takes about 24 CPU minutes,
# so it is kept out of UNIT_TESTS.
test_tap_wrap: test_tap
	@$(call run_test,test_tap_seed4_wrap,$(TAP_BUILD)/sim +seed=4 +wrap=1 $(TAP_RUN_ARGS))

lint_tap: lint_common
	$(VERILATOR) --lint-only -Wall --top-module tq_cmd_tap dv/unit/tap/lint.vlt $(TAP_RTL) $(TAP_CHK)
	$(VERILATOR) --lint-only -Wall dv/unit/tap/lint.vlt rtl/pkg/tq_pkg.sv rtl/chk/tq_cmd_tap_chk.sv \
	  --top-module tq_cmd_tap_chk
	for top in tq_sync tq_ram_1p tq_ram_2p; do \
	  $(VERILATOR) --lint-only -Wall --top-module $$top $(LIB_RTL) || exit 1; \
	done
	$(SLANG) --allow-toplevel-iface-ports --top tq_cmd_tap $(TAP_RTL) $(TAP_CHK)
	$(SLANG) --top tq_sync $(LIB_RTL)
