# SEEDS OF THE THERMAL RECOVERY TESTS
# Odd seeds recover after GOOD_RUN 8, even seeds after GOOD_RUN 3
TOP_SEEDS_therm_reset_step := 1 2
TOP_SEEDS_therm_lost_step  := 1 2

THERM_NAMES   := therm_reset_step therm_lost_step
THERM_TARGETS := $(addprefix test_top_,$(THERM_NAMES))
TOP_TESTS     += $(THERM_TARGETS)

.PHONY: $(THERM_TARGETS)

$(THERM_TARGETS): test_top_%: $(TOP_SIM) $(TOP_DIR)/cases.txt
	@mkdir -p $(TOP_LOGS) $(TOP_DIR)/cov
	@$(call top_runs,$*,$(TOP_SEEDS_$*))
