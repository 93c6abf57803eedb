# SEEDS OF THE LOOP ENTRY TESTS
# pwr_cap_entry_limit commits PWR_LIMIT and MODE 4 together. pwr_rejoin_step places a controller
# step across the end of the rejoin after reset, whose timing does not depend on the seed.
TOP_SEEDS_pwr_cap_entry_limit := 1 2
TOP_SEEDS_pwr_rejoin_step     := 1 2

LOOP_ENTRY_NAMES   := pwr_cap_entry_limit pwr_rejoin_step
LOOP_ENTRY_TARGETS := $(addprefix test_top_,$(LOOP_ENTRY_NAMES))
TOP_TESTS          += $(LOOP_ENTRY_TARGETS)

# tb_top.sv names this package, so it stays last. The prerequisites of TOP_SIM were expanded in
# top.mk, so the new source is added to them here.
TOP_TB_SRCS := $(filter-out dv/tb/tb_top.sv,$(TOP_TB_SRCS)) dv/tb/tq_loop_entry_tests.sv dv/tb/tb_top.sv
TOP_DEPS    += dv/tb/tq_loop_entry_tests.sv
$(TOP_SIM): dv/tb/tq_loop_entry_tests.sv

.PHONY: $(LOOP_ENTRY_TARGETS)

$(LOOP_ENTRY_TARGETS): test_top_%: $(TOP_SIM) $(TOP_DIR)/cases.txt
	@mkdir -p $(TOP_LOGS) $(TOP_DIR)/cov
	@$(call top_runs,$*,$(TOP_SEEDS_$*))
