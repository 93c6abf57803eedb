BUDGET_BUILD    := $(BUILD)/unit_budget
BUDGET_RTL      := rtl/pkg/tq_pkg.sv rtl/csr/tq_csr_pkg.sv rtl/if/*.sv -f rtl/budget/budget.f \
                   -f rtl/cas/cas.f
BUDGET_CHK      := rtl/chk/tq_act_budget_chk.sv rtl/chk/tq_act_budget_bind.sv \
                   rtl/chk/tq_cas_limit_chk.sv rtl/chk/tq_cas_limit_bind.sv
BUDGET_TB       := +incdir+dv/unit/budget dv/unit/budget/budget_ref_pkg.sv dv/unit/budget/tb_budget.sv
BUDGET_SEEDS    := 1 2 3

# The generated code takes about 260 s of CPU to compile at -O1 and a mutant recompiles much of
# it, while a run takes 1 s, so the model is compiled at -O0 (about 140 s to build and 20 s a run).
# The DFG pass is off for the same reason as in the gate bench. A mutant such as M017 renumbers
# its temporaries in the shared header, and its copy then recompiles every file (62 CPU s against
# 12 s without DFG, scripts/mutants_run.py). A run is about 10 % slower without DFG.
BUDGET_VL_FLAGS  = $(patsubst -O1,-O0,$(VL_SIM_FLAGS)) -fno-dfg

# Assertion errors are counted by the testbench, so every run goes on to its summary line
BUDGET_RUN_ARGS  = +verilator+error+limit+1000 +verilator+coverage+file+$(BUDGET_BUILD)/coverage_$(1).dat

UNIT_TESTS += test_budget
.PHONY: test_budget lint_budget

test_budget:
	mkdir -p $(BUDGET_BUILD)
	$(VERILATOR) $(BUDGET_VL_FLAGS) --top-module tb_budget -Mdir $(BUDGET_BUILD) -o sim \
	  $(BUDGET_RTL) $(BUDGET_CHK) $(BUDGET_TB)
	@status=0; \
	for seed in $(BUDGET_SEEDS); do \
	  scripts/run_test.sh $(TEST_LOGS) test_budget_seed$$seed $(BUDGET_BUILD)/sim +seed=$$seed \
	    $(call BUDGET_RUN_ARGS,$$seed) || { status=1; test -z "$$MUTANT_RUN" || break; }; \
	done; \
	exit $$status

lint_budget:
	$(VERILATOR) --lint-only -Wall --top-module tq_act_budget dv/unit/budget/lint.vlt \
	  $(BUDGET_RTL) rtl/chk/tq_act_budget_chk.sv \
	  rtl/chk/tq_act_budget_bind.sv
	$(SLANG) -Wextra -Werror --allow-toplevel-iface-ports --top tq_act_budget $(BUDGET_RTL) \
	  rtl/chk/tq_act_budget_chk.sv rtl/chk/tq_act_budget_bind.sv
	$(VERILATOR) --lint-only -Wall --top-module tq_cas_limit dv/unit/budget/lint.vlt \
	  rtl/pkg/tq_pkg.sv rtl/if/*.sv -f rtl/cas/cas.f rtl/chk/tq_cas_limit_chk.sv \
	  rtl/chk/tq_cas_limit_bind.sv
	$(SLANG) -Wextra -Werror --allow-toplevel-iface-ports --top tq_cas_limit rtl/pkg/tq_pkg.sv \
	  rtl/if/*.sv -f rtl/cas/cas.f rtl/chk/tq_cas_limit_chk.sv rtl/chk/tq_cas_limit_bind.sv
