POOL_BUILD      := $(BUILD)/unit_pool
POOL_RTL        := rtl/pkg/tq_pkg.sv rtl/if/*.sv -f rtl/pool/pool.f
POOL_CHK        := rtl/chk/tq_pool_chk.sv rtl/chk/tq_pool_bind.sv
POOL_TB         := dv/unit/pool/tb_pool.sv
POOL_SEEDS      := 1 2 3

# Assertion errors are counted by the testbench, so every run goes on to its summary line
POOL_RUN_ARGS    = +verilator+error+limit+1000

UNIT_TESTS += test_pool
.PHONY: test_pool lint_pool

test_pool:
	mkdir -p $(POOL_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_pool -Mdir $(POOL_BUILD) -o sim \
	  $(POOL_RTL) $(POOL_CHK) $(POOL_TB)
	@status=0; \
	for seed in $(POOL_SEEDS); do \
	  scripts/run_test.sh $(TEST_LOGS) test_pool_seed$$seed $(POOL_BUILD)/sim +seed=$$seed \
	    $(POOL_RUN_ARGS) || { status=1; test -z "$$MUTANT_RUN" || break; }; \
	done; \
	exit $$status

# The unit is linted alone, with and without its checker
lint_pool:
	$(VERILATOR) --lint-only -Wall --top-module tq_pool dv/unit/pool/lint.vlt $(POOL_RTL)
	$(VERILATOR) --lint-only -Wall --top-module tq_pool dv/unit/pool/lint.vlt $(POOL_RTL) \
	  $(POOL_CHK)
	$(SLANG) -Wextra -Werror --allow-toplevel-iface-ports --top tq_pool $(POOL_RTL)
	$(SLANG) -Wextra -Werror --allow-toplevel-iface-ports --top tq_pool $(POOL_RTL) $(POOL_CHK)
