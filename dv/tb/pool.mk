# SEEDS OF THE BUDGET POOLING TESTS
# pool_loss drops the token with the block capped and borrowing, on the hop just after the block on
# seed 1 and on another hop on seed 2, and with the block idle and lending just after it on seed 3.
TOP_SEEDS_pool_borrow := 1 2 3
TOP_SEEDS_pool_recall := 1 2 3
TOP_SEEDS_pool_loss   := 1 2 3
TOP_SEEDS_pool_lend   := 1 2
TOP_SEEDS_pool_regs   := 1 2
TOP_SEEDS_pool_master_rise := 1 2

POOL_NAMES   := pool_borrow pool_recall pool_loss pool_lend pool_regs pool_master_rise
POOL_TARGETS := $(addprefix test_top_,$(POOL_NAMES))
TOP_TESTS    += $(POOL_TARGETS)

# tb_top.sv names these packages, so it stays last. The prerequisites of TOP_SIM were expanded in
# top.mk, so the new sources are added to them here.
POOL_ENV    := dv/env/pool/tq_ring_if.sv dv/env/pool/tq_pool_env_pkg.sv
POOL_DEPS   := $(POOL_ENV) $(wildcard dv/env/pool/*.svh) dv/tb/tq_pool_tests.sv
TOP_TB_SRCS := $(filter-out dv/tb/tb_top.sv $(POOL_ENV),$(TOP_TB_SRCS)) $(POOL_ENV) dv/tb/tq_pool_tests.sv \
               dv/tb/tb_top.sv
TOP_DEPS    += $(POOL_DEPS)
$(TOP_SIM): $(POOL_DEPS)

.PHONY: $(POOL_TARGETS)

$(POOL_TARGETS): test_top_%: $(TOP_SIM) $(TOP_DIR)/cases.txt
	@mkdir -p $(TOP_LOGS) $(TOP_DIR)/cov
	@fail=0; for s in $(TOP_SEEDS_$*); do \
	  run="$(TOP_SIM) +test=$* +seed=$$s +verilator+seed+$$s $(TOP_RUN_ARGS) \
	       +verilator+coverage+file+$(TOP_DIR)/cov/$*_$$s.dat"; \
	  scripts/run_test.sh $(TOP_LOGS) top_$*_$$s $$run || { fail=1; test -z "$$MUTANT_RUN" || break; }; \
	done; exit $$fail
