# SEEDS OF THE STATISTICS TESTS
TOP_SEEDS_stats_counters := 1 2 3
TOP_SEEDS_stats_access   := 1 2
TOP_SEEDS_stats_wrap     := 1 2
TOP_SEEDS_stats_telem    := 1 2
TOP_SEEDS_stats_log      := 1 2
TOP_SEEDS_stats_irq      := 1 2
TOP_SEEDS_stats_reset    := 1 2

STATS_NAMES   := stats_counters stats_access stats_wrap stats_telem stats_log stats_irq stats_reset
STATS_TARGETS := $(addprefix test_top_,$(STATS_NAMES))
TOP_TESTS     += $(STATS_TARGETS)

.PHONY: $(STATS_TARGETS)

$(STATS_TARGETS): test_top_%: $(TOP_SIM) $(TOP_DIR)/cases.txt
	@mkdir -p $(TOP_LOGS) $(TOP_DIR)/cov
	@$(call top_runs,$*,$(TOP_SEEDS_$*))
