# SEEDS OF THE POWER, THERMAL AND EMERGENCY TESTS
# Every power-cap case is its own test, named pwr_cap_<mix>_<telemetry>: reads at a high row-hit
# rate, the mixed stream, or activates at a low row-hit rate with writes, each with clean telemetry
# and with 10 % of the samples corrupted.
PWR_CAP_CASES := reads_clean reads_corrupt mixed_clean mixed_corrupt acts_clean acts_corrupt
PWR_CAP_NAMES := $(addprefix pwr_cap_,$(PWR_CAP_CASES))
$(foreach c,$(PWR_CAP_NAMES),$(eval TOP_SEEDS_$(c) := 1 2 3))

TOP_SEEDS_pwr_emergency    := 1 2
TOP_SEEDS_pwr_cap_lull     := 1 2 3
TOP_SEEDS_pwr_cap_rank     := 1 2 3
TOP_SEEDS_pwr_fallback     := 1 2
TOP_SEEDS_pwr_thermal      := 1 2
TOP_SEEDS_pwr_corner_ref   := 1
TOP_SEEDS_pwr_corner_stuck := 1 2 3
TOP_SEEDS_pwr_pd_hint      := 1 2

# The probes of the measurement prints are bound into the RTL units. A netlist build has none of
# those modules, so its binds find nothing and the prints read zero.
TOP_TB_SRCS := $(patsubst dv/env/pwr/tq_pwr_env_pkg.sv,dv/env/pwr/tq_pwr_env_pkg.sv dv/env/pwr/tq_pwr_probe.sv,\
                 $(TOP_TB_SRCS))

PWR_NAMES   := pwr_emergency $(PWR_CAP_NAMES) pwr_cap_lull pwr_cap_rank pwr_fallback pwr_thermal pwr_corner_ref \
               pwr_corner_stuck pwr_pd_hint
PWR_TARGETS := $(addprefix test_top_,$(PWR_NAMES))
TOP_TESTS   += $(PWR_TARGETS)

.PHONY: $(PWR_TARGETS) test_top_pwr_cap

# All six power-cap cases; the runs stay apart in TOP_TESTS, since test_top_delayed sums by test
test_top_pwr_cap: $(addprefix test_top_,$(PWR_CAP_NAMES))

$(PWR_TARGETS): test_top_%: $(TOP_SIM) $(TOP_DIR)/cases.txt
	@mkdir -p $(TOP_LOGS) $(TOP_DIR)/cov
	@$(call top_runs,$*,$(TOP_SEEDS_$*))
