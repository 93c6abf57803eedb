# SEEDS OF THE ENERGY CREDIT TESTS
# credit_burst pins the budget at half the uncapped command power with a depth of 16384 pJ on odd
# seeds, and at 65 % with 8000 pJ on even seeds. credit_e1 runs STARVE_BOUND 128 on odd seeds and
# 64 on even seeds. credit_saturate keeps every rank urgent under MODE 6 on odd seeds, and runs the
# power cap at 0 mW, then 300 mW and 3000 mW, under full traffic on even seeds.
TOP_SEEDS_credit_burst    := 1 2
TOP_SEEDS_credit_e1       := 1 2
TOP_SEEDS_credit_e2       := 1
TOP_SEEDS_credit_saturate := 1 2

CREDIT_NAMES   := credit_burst credit_e1 credit_e2 credit_saturate
CREDIT_TARGETS := $(addprefix test_top_,$(CREDIT_NAMES))
TOP_TESTS      += $(CREDIT_TARGETS)

# tb_top.sv names this package, so it stays last. TOP_DEPS is read by reduced.mk after this file,
# while the prerequisites of TOP_SIM were expanded in top.mk.
TOP_TB_SRCS := $(filter-out dv/tb/tb_top.sv,$(TOP_TB_SRCS)) dv/tb/tq_credit_tests.sv dv/tb/tb_top.sv
TOP_DEPS    += dv/tb/tq_credit_tests.sv
$(TOP_SIM): dv/tb/tq_credit_tests.sv

.PHONY: $(CREDIT_TARGETS)

$(CREDIT_TARGETS): test_top_%: $(TOP_SIM) $(TOP_DIR)/cases.txt
	@mkdir -p $(TOP_LOGS) $(TOP_DIR)/cov
	@$(call top_runs,$*,$(TOP_SEEDS_$*))
