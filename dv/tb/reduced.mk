include syn/reduced.mk

RED_DIR     := $(BUILD)/top_reduced
RED_SIM     := $(RED_DIR)/sim
RED_DEFINES := $(addprefix -D,$(TQ_REDUCED_DEFINES))

# SEEDS AND TESTS
# The first seed of each test's own list. tenant_absent needs a build with fewer tenants than the
# register map, so it runs only here.
RED_SEEDS_tenant_absent := 1
red_seed = $(firstword $(TOP_SEEDS_$(1)) $(REF_SEEDS_$(1)) $(RED_SEEDS_$(1)))

# Left out:
# - faw_boundary, width_hold_replay, reset_mid_traffic and self_refresh_exit play directed cases
#   (dv/tests/cases) written for four ranks and eight bank groups.
# - throughput needs 75 % of the offers to carry four candidates, which two ranks of eight banks per
#   subchannel cannot supply.
RED_NAMES := path_random decode_classes transparency act_limits min_share split_r4 zero_budget \
             bw_cap mode_change starve transparency_modes throttle_caps throttle_credit \
             $(REF_NAMES) \
             $(PWR_NAMES) \
             $(STATS_NAMES) $(THERM_NAMES) $(CREDIT_NAMES) \
             $(TENANT_NAMES) $(TENANT_DIRECTED_NAMES) tenant_absent

RED_TARGETS := $(addprefix test_reduced_,$(RED_NAMES))

.PHONY: test_top_reduced top_reduced_sim $(RED_TARGETS)

top_reduced_sim: $(RED_SIM)

$(RED_SIM): VL_GROUPS := 2
$(RED_SIM): $(TOP_DEPS) syn/reduced.mk
	@mkdir -p $(RED_DIR)
	$(call top_build,$(RED_DIR),$(RED_DEFINES))

# One run per test. The targets, logs (reduced_<test>_<seed>) and coverage files are named apart
# from those of the full-size runs, which test_top_delayed and the coverage merge collect, so these
# targets must stay out of TOP_TESTS.
$(RED_TARGETS): test_reduced_%: $(RED_SIM) $(TOP_DIR)/cases.txt
	@mkdir -p $(RED_DIR)/cov
	@test -n "$(call red_seed,$*)" || { echo "FAIL: reduced_$* (no seed list)"; exit 1; }
	@$(call run_test,reduced_$*_$(call red_seed,$*),$(RED_SIM) +test=$* +seed=$(call red_seed,$*) \
	  +verilator+seed+$(call red_seed,$*) $(TOP_RUN_ARGS) \
	  +verilator+coverage+file+$(RED_DIR)/cov/$*_$(call red_seed,$*).dat)

# dv/tb_reg/reg.mk adds the register tests at the same sizes
test_top_reduced: $(RED_TARGETS)
