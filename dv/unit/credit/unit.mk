CREDIT_BUILD    := $(BUILD)/unit_credit
CREDIT_RTL      := rtl/pkg/tq_pkg.sv rtl/if/*.sv -f rtl/cas/cas.f
CREDIT_CHK      := rtl/chk/tq_energy_credit_chk.sv rtl/chk/tq_energy_credit_bind.sv
CREDIT_TB        = $(UNIT_TB_COMMON) dv/unit/credit/credit_ref_pkg.sv dv/unit/credit/tb_credit.sv
CREDIT_SEEDS    := 1 2 3

# Assertion errors are counted by the testbench, so every run goes on to its summary line
CREDIT_RUN_ARGS  = +verilator+error+limit+1000 +verilator+coverage+file+$(CREDIT_BUILD)/coverage_$(1).dat

UNIT_TESTS += test_credit
.PHONY: test_credit lint_credit

test_credit:
	mkdir -p $(CREDIT_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_credit -Mdir $(CREDIT_BUILD) -o sim \
	  $(CREDIT_RTL) $(CREDIT_CHK) $(CREDIT_TB)
	@$(call unit_seeds,test_credit,$(CREDIT_SEEDS),$(CREDIT_BUILD)/sim +seed=$$seed \
	  $(call CREDIT_RUN_ARGS,$$seed)); \
	exit $$status

lint_credit: lint_common
	$(VERILATOR) --lint-only -Wall --top-module tq_energy_credit dv/unit/credit/lint.vlt \
	  $(CREDIT_RTL) $(CREDIT_CHK)
	$(SLANG) -Wextra -Werror --allow-toplevel-iface-ports --top tq_energy_credit $(CREDIT_RTL) \
	  $(CREDIT_CHK)
