# SEEDS OF EVERY REFRESH TEST
REF_SEEDS_ref_throttle_modes := 1 2
REF_SEEDS_ref_pullin         := 1 2
REF_SEEDS_ref_urgent_exempt  := 1 2
REF_SEEDS_ref_raa            := 1 2
REF_SEEDS_ref_watchdog       := 1 2
REF_SEEDS_ref_temperature    := 1 2
REF_SEEDS_ref_reset          := 1 2
REF_SEEDS_ref_bound_bw       := 1
REF_SEEDS_ref_bound_bw_hot   := 2
REF_SEEDS_ref_bound_act      := 1
REF_SEEDS_ref_bound_act_hot  := 2

REF_NAMES   := ref_throttle_modes ref_pullin ref_urgent_exempt ref_raa ref_watchdog ref_temperature \
               ref_reset ref_bound_bw ref_bound_bw_hot ref_bound_act ref_bound_act_hot
REF_TARGETS := $(addprefix test_top_,$(REF_NAMES))
TOP_TESTS   += $(REF_TARGETS)

.PHONY: $(REF_TARGETS)

# One run per seed, named top_<test>_<seed>, on the top-level simulation of top.mk
$(REF_TARGETS): test_top_%: $(TOP_SIM) $(TOP_DIR)/cases.txt
	@mkdir -p $(TOP_LOGS) $(TOP_DIR)/cov
	@$(call top_runs,$*,$(REF_SEEDS_$*))
