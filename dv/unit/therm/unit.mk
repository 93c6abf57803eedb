THERM_BUILD     := $(BUILD)/unit_therm
THERM_RTL       := rtl/pkg/tq_pkg.sv rtl/if/*.sv -f rtl/lib/lib.f -f rtl/thermal/thermal.f \
                   -f rtl/energy/energy.f
THERM_CHK       := rtl/chk/tq_thermal_chk.sv rtl/chk/tq_thermal_bind.sv \
                   rtl/chk/tq_energy_est_chk.sv rtl/chk/tq_energy_est_bind.sv
THERM_TB         = $(UNIT_TB_COMMON) dv/unit/therm/therm_ref_pkg.sv dv/unit/therm/tb_therm.sv
THERM_SEEDS     := 1 2 3

# The testbench counts assertion errors itself, so a run goes on to its summary line
THERM_RUN_ARGS   = +verilator+error+limit+1000 \
                   +verilator+coverage+file+$(THERM_BUILD)/coverage_$(1).dat

UNIT_TESTS += test_therm
.PHONY: test_therm lint_therm

test_therm:
	mkdir -p $(THERM_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_therm -Mdir $(THERM_BUILD) -o sim \
	  $(THERM_RTL) $(THERM_CHK) $(THERM_TB)
	@$(call unit_seeds,test_therm,$(THERM_SEEDS),$(THERM_BUILD)/sim +seed=$$seed \
	  $(call THERM_RUN_ARGS,$$seed)); \
	if [ $$status -eq 0 ] || [ -z "$$MUTANT_RUN" ]; then \
	  scripts/run_test.sh $(TEST_LOGS) test_therm_seed4_saturate $(THERM_BUILD)/sim +seed=4 +saturate \
	    $(call THERM_RUN_ARGS,saturate) || status=1; \
	fi; \
	exit $$status

# Each unit is linted alone, with and without its checker
lint_therm: lint_common
	$(VERILATOR) --lint-only -Wall --top-module tq_thermal dv/unit/therm/lint.vlt \
	  rtl/pkg/tq_pkg.sv rtl/if/*.sv -f rtl/lib/lib.f -f rtl/thermal/thermal.f
	$(VERILATOR) --lint-only -Wall --top-module tq_thermal dv/unit/therm/lint.vlt \
	  rtl/pkg/tq_pkg.sv rtl/if/*.sv -f rtl/lib/lib.f -f rtl/thermal/thermal.f \
	  rtl/chk/tq_thermal_chk.sv rtl/chk/tq_thermal_bind.sv
	$(VERILATOR) --lint-only -Wall --top-module tq_energy_est dv/unit/therm/lint.vlt \
	  rtl/pkg/tq_pkg.sv rtl/if/*.sv -f rtl/lib/lib.f -f rtl/energy/energy.f
	$(VERILATOR) --lint-only -Wall --top-module tq_energy_est dv/unit/therm/lint.vlt \
	  rtl/pkg/tq_pkg.sv rtl/if/*.sv -f rtl/lib/lib.f -f rtl/energy/energy.f \
	  rtl/chk/tq_energy_est_chk.sv rtl/chk/tq_energy_est_bind.sv
	$(SLANG) -Wextra -Werror --allow-toplevel-iface-ports --top tq_thermal \
	  rtl/pkg/tq_pkg.sv rtl/if/*.sv -f rtl/lib/lib.f -f rtl/thermal/thermal.f
	$(SLANG) -Wextra -Werror --allow-toplevel-iface-ports --top tq_thermal \
	  rtl/pkg/tq_pkg.sv rtl/if/*.sv -f rtl/lib/lib.f -f rtl/thermal/thermal.f \
	  rtl/chk/tq_thermal_chk.sv rtl/chk/tq_thermal_bind.sv
	$(SLANG) -Wextra -Werror --allow-toplevel-iface-ports --top tq_energy_est \
	  rtl/pkg/tq_pkg.sv rtl/if/*.sv -f rtl/lib/lib.f -f rtl/energy/energy.f
	$(SLANG) -Wextra -Werror --allow-toplevel-iface-ports --top tq_energy_est \
	  rtl/pkg/tq_pkg.sv rtl/if/*.sv -f rtl/lib/lib.f -f rtl/energy/energy.f \
	  rtl/chk/tq_energy_est_chk.sv rtl/chk/tq_energy_est_bind.sv
