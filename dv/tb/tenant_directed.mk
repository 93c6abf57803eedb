# SEEDS OF THE DIRECTED TENANT TESTS AND THE TENANT STATISTICS TEST
# tenant_pwr_step is a power-cap run of about 150,000 cycles, so it runs one seed. tenant_pwr_windup
# runs two, at about 100 CPU seconds each, since the review case it builds depends on the traffic.
TOP_SEEDS_tenant_zero_limit   := 1 2
TOP_SEEDS_tenant_mode_clear   := 1 2
TOP_SEEDS_tenant_remap        := 1 2
TOP_SEEDS_tenant_last_unit    := 1 2
TOP_SEEDS_tenant_split_demand := 1 2
TOP_SEEDS_tenant_rank_limits  := 1 2
TOP_SEEDS_tenant_emergency    := 1 2
TOP_SEEDS_tenant_credit       := 1 2
TOP_SEEDS_tenant_starve       := 1 2
TOP_SEEDS_tenant_pwr_step     := 1
TOP_SEEDS_tenant_pwr_windup   := 1 2
TOP_SEEDS_tenant_reserve_wait := 1 2
TOP_SEEDS_stats_tenant        := 1 2

TENANT_DIRECTED_NAMES   := tenant_zero_limit tenant_mode_clear tenant_remap tenant_last_unit \
                           tenant_split_demand tenant_rank_limits tenant_emergency tenant_credit \
                           tenant_starve tenant_pwr_step tenant_pwr_windup tenant_reserve_wait \
                           stats_tenant
TENANT_DIRECTED_TARGETS := $(addprefix test_top_,$(TENANT_DIRECTED_NAMES))
TOP_TESTS               += $(TENANT_DIRECTED_TARGETS)

# tb_top reaches these tests through tq_stats_test_pkg, so the package goes just before that file.
# The prerequisites of TOP_SIM were expanded in top.mk, so the new source is added to them here.
TOP_TB_SRCS := $(patsubst dv/tb/tq_stats_tests.sv,dv/tb/tq_tenant_directed.sv dv/tb/tq_stats_tests.sv,$(TOP_TB_SRCS))
TOP_DEPS    += dv/tb/tq_tenant_directed.sv
$(TOP_SIM): dv/tb/tq_tenant_directed.sv

.PHONY: $(TENANT_DIRECTED_TARGETS) test_top_tenant_directed

test_top_tenant_directed: $(TENANT_DIRECTED_TARGETS)

$(TENANT_DIRECTED_TARGETS): test_top_%: $(TOP_SIM) $(TOP_DIR)/cases.txt
	@mkdir -p $(TOP_LOGS) $(TOP_DIR)/cov
	@$(call top_runs,$*,$(TOP_SEEDS_$*))
