# SEEDS OF THE POWER, THERMAL AND EMERGENCY TESTS
# pwr_cap and pwr_cap_mixed run clean telemetry on odd seeds and 10 % corrupted samples on even seeds
TOP_SEEDS_pwr_emergency    := 1 2
TOP_SEEDS_pwr_cap          := 1 2
TOP_SEEDS_pwr_cap_mixed    := 1 2
TOP_SEEDS_pwr_fallback     := 1 2
TOP_SEEDS_pwr_thermal      := 1 2
TOP_SEEDS_pwr_corner_ref   := 1
TOP_SEEDS_pwr_corner_stuck := 1
TOP_SEEDS_pwr_pd_hint      := 1 2

PWR_NAMES   := pwr_emergency pwr_cap pwr_cap_mixed pwr_fallback pwr_thermal pwr_corner_ref \
               pwr_corner_stuck pwr_pd_hint
PWR_TARGETS := $(addprefix test_top_,$(PWR_NAMES))
TOP_TESTS   += $(PWR_TARGETS)

.PHONY: $(PWR_TARGETS)

$(PWR_TARGETS): test_top_%: $(TOP_SIM) $(TOP_DIR)/cases.txt
	@mkdir -p $(TOP_LOGS) $(TOP_DIR)/cov
	@fail=0; for s in $(TOP_SEEDS_$*); do \
	  run="$(TOP_SIM) +test=$* +seed=$$s +verilator+seed+$$s $(TOP_RUN_ARGS) \
	       +verilator+coverage+file+$(TOP_DIR)/cov/$*_$$s.dat"; \
	  scripts/run_test.sh $(TOP_LOGS) top_$*_$$s $$run || { fail=1; test -z "$$MUTANT_RUN" || break; }; \
	done; exit $$fail
