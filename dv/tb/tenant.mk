# SEEDS OF THE TENANT BUDGET TESTS
# tenant_window runs the held tenant with MIN_SHARE 1 and no forcing on seeds 1 and 4, with
# STARVE_BOUND 256 on seed 2 and with MIN_SHARE 4 on seed 3. tenant_isolation holds the odd
# tenants on odd seeds and the even tenants on even seeds.
TOP_SEEDS_tenant_window      := 1 2 3 4
TOP_SEEDS_tenant_isolation   := 1 2
TOP_SEEDS_tenant_path_random := 1 2 3 4 5 6

TENANT_NAMES   := tenant_window tenant_isolation tenant_path_random
TENANT_TARGETS := $(addprefix test_top_,$(TENANT_NAMES))
TOP_TESTS      += $(TENANT_TARGETS)

# tb_top.sv names this package, so it stays last. The prerequisites of TOP_SIM were expanded in
# top.mk, so the new source is added to them here.
TOP_TB_SRCS := $(filter-out dv/tb/tb_top.sv,$(TOP_TB_SRCS)) dv/tb/tq_tenant_tests.sv dv/tb/tb_top.sv
TOP_DEPS    += dv/tb/tq_tenant_tests.sv
$(TOP_SIM): dv/tb/tq_tenant_tests.sv

.PHONY: $(TENANT_TARGETS)

$(TENANT_TARGETS): test_top_%: $(TOP_SIM) $(TOP_DIR)/cases.txt
	@mkdir -p $(TOP_LOGS) $(TOP_DIR)/cov
	@$(call top_runs,$*,$(TOP_SEEDS_$*))
