LOOP_BUILD      := $(BUILD)/unit_loop
LOOP_RTL        := rtl/pkg/tq_pkg.sv rtl/csr/tq_csr_pkg.sv rtl/if/*.sv rtl/lib/tq_mult.sv \
                   -f rtl/loop/loop.f
LOOP_CHK        := rtl/chk/tq_cap_loop_chk.sv rtl/chk/tq_cap_loop_bind.sv
LOOP_TB          = +incdir+dv/unit/loop $(UNIT_TB_COMMON) \
                   dv/unit/loop/tb_cap_loop_pkg.sv dv/unit/loop/tb_cap_loop.sv
LOOP_SEEDS      := 1 2 3

# Assertion errors are counted by the testbench, so every run goes on to its summary line
LOOP_RUN_ARGS    = +verilator+error+limit+1000

UNIT_TESTS += test_loop
.PHONY: test_loop lint_loop

test_loop:
	mkdir -p $(LOOP_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_cap_loop -Mdir $(LOOP_BUILD) -o sim \
	  $(LOOP_RTL) $(LOOP_CHK) $(LOOP_TB)
	@$(call unit_seeds,test_loop,$(LOOP_SEEDS),$(LOOP_BUILD)/sim +seed=$$seed $(LOOP_RUN_ARGS)); \
	exit $$status

lint_loop: lint_common
	$(VERILATOR) --lint-only -Wall --top-module tq_cap_loop dv/unit/loop/lint.vlt $(LOOP_RTL) $(LOOP_CHK)
	$(SLANG) -Wextra -Werror --allow-toplevel-iface-ports --top tq_cap_loop $(LOOP_RTL) $(LOOP_CHK)
