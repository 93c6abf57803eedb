TENANT_BUILD    := $(BUILD)/unit_tenant
TENANT_RTL      := rtl/pkg/tq_pkg.sv rtl/csr/tq_csr_pkg.sv rtl/if/*.sv -f rtl/budget/budget.f
TENANT_CHK      := rtl/chk/tq_tenant_chk.sv
TENANT_TB        = +incdir+dv/unit/budget $(UNIT_TB_COMMON) \
                   dv/unit/tenant/tenant_ref_pkg.sv dv/unit/tenant/tb_tenant.sv
TENANT_SEEDS    := 1 2 3

# Assertion errors are counted by the testbench, so every run goes on to its summary line
TENANT_RUN_ARGS  = +verilator+error+limit+1000 +verilator+coverage+file+$(TENANT_BUILD)/coverage_$(1).dat

UNIT_TESTS += test_tenant
.PHONY: test_tenant lint_tenant

test_tenant:
	mkdir -p $(TENANT_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_tenant -Mdir $(TENANT_BUILD) -o sim \
	  $(TENANT_RTL) $(TENANT_CHK) $(TENANT_TB)
	@$(call unit_seeds,test_tenant,$(TENANT_SEEDS),$(TENANT_BUILD)/sim +seed=$$seed \
	  $(call TENANT_RUN_ARGS,$$seed)); \
	exit $$status

lint_tenant: lint_common
	$(VERILATOR) --lint-only -Wall --top-module tq_tenant dv/unit/tenant/lint.vlt $(TENANT_RTL) \
	  $(TENANT_CHK)
	$(SLANG) -Wextra -Werror --allow-toplevel-iface-ports --top tq_tenant $(TENANT_RTL) $(TENANT_CHK)
