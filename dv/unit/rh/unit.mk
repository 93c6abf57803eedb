RH_BUILD        := $(BUILD)/unit_rh
RH_RTL          := rtl/pkg/tq_pkg.sv rtl/csr/tq_csr_pkg.sv rtl/if/*.sv -f rtl/rh/rh.f
RH_CHK          := rtl/chk/tq_rh_steer_chk.sv rtl/chk/tq_rh_steer_bind.sv \
                   rtl/chk/tq_formal_props_rh.sv rtl/chk/tq_formal_props_rh_bind.sv
RH_TB            = $(UNIT_TB_COMMON) dv/unit/rh/rh_ref_pkg.sv dv/unit/rh/tb_rh.sv
RH_SEEDS        := 1 2 3

# Assertion errors are counted by the testbench, so every run goes on to its summary line
RH_RUN_ARGS      = +verilator+error+limit+1000 +verilator+coverage+file+$(RH_BUILD)/coverage_$(1).dat

UNIT_TESTS += test_rh
.PHONY: test_rh lint_rh

test_rh:
	mkdir -p $(RH_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_rh -Mdir $(RH_BUILD) -o sim \
	  $(RH_RTL) $(RH_CHK) $(RH_TB)
	@$(call unit_seeds,test_rh,$(RH_SEEDS),$(RH_BUILD)/sim +seed=$$seed $(call RH_RUN_ARGS,$$seed)); \
	exit $$status

lint_rh: lint_common
	$(VERILATOR) --lint-only -Wall --top-module tq_rh_steer dv/unit/rh/lint.vlt $(RH_RTL) $(RH_CHK)
	$(SLANG) -Wextra -Werror --allow-toplevel-iface-ports --top tq_rh_steer $(RH_RTL) $(RH_CHK)
