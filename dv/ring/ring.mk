RING_DIR     := $(BUILD)/ring
RING_SIM     := $(RING_DIR)/sim
RING_POOL_F  ?= rtl/pool/pool.f
RING_CHK     ?= rtl/chk/tq_pool_chk.sv rtl/chk/tq_pool_bind.sv
RING_SRCS    := rtl/pkg/tq_pkg.sv rtl/if/tq_cfg_if.sv rtl/if/tq_pool_if.sv dv/env/pool/tq_ring_if.sv \
                dv/ring/tq_ring_ctl_if.sv dv/ring/tq_ring_pkg.sv dv/ring/tb_ring.sv
RING_DEPS    := $(RING_SRCS) $(wildcard dv/ring/*.svh) $(RING_POOL_F) $(RING_CHK) \
                $(wildcard rtl/pool/*.sv)
RING_CASES   := $(sort $(wildcard dv/tests/cases/pool_*.txt))

# SEEDS OF EVERY RING TEST
RING_SEEDS_random        := 1 2 3 4 5 6 7 8
RING_SEEDS_b1_disable    := 1 2
RING_SEEDS_b1_loss       := 1 2
RING_SEEDS_b2_move       := 1 2
RING_SEEDS_b2_base       := 1 2
RING_SEEDS_master_reset  := 1 2
RING_SEEDS_unit_reset    := 1 2
RING_SEEDS_lease_restart := 1
RING_SEEDS_dead_band     := 1 2
RING_SEEDS_full_token    := 1 2
RING_SEEDS_expiry_quiet  := 1 2
RING_SEEDS_keep_claim    := 1
RING_SEEDS_case          := 1
RING_CYCLES              := 200000

RING_NAMES   := random b1_disable b1_loss b2_move b2_base master_reset unit_reset lease_restart \
                dead_band full_token expiry_quiet keep_claim
RING_TARGETS := $(addprefix ring_,$(RING_NAMES))
UNIT_TESTS   += $(RING_TARGETS) ring_case

.PHONY: $(RING_TARGETS) ring_case ring_sim

ring_sim: $(RING_SIM)

$(RING_SIM): $(RING_DEPS)
	@mkdir -p $(RING_DIR)
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_ring -Mdir $(RING_DIR) -o sim +incdir+dv/ring \
	  rtl/pkg/tq_pkg.sv rtl/if/tq_cfg_if.sv rtl/if/tq_pool_if.sv -f $(RING_POOL_F) $(RING_CHK) \
	  dv/env/pool/tq_ring_if.sv dv/ring/tq_ring_ctl_if.sv dv/ring/tq_ring_pkg.sv dv/ring/tb_ring.sv

# One run per seed, named ring_<test>_<seed>
$(RING_TARGETS): ring_%: $(RING_SIM)
	@fail=0; for s in $(RING_SEEDS_$*); do \
	  $(call run_test,ring_$*_$$s,$(RING_SIM) +test=$* +seed=$$s +cycles=$(RING_CYCLES) \
	    +verilator+seed+$$s) || { fail=1; test -z "$$MUTANT_RUN" || break; }; \
	done; exit $$fail

# One run per case file, named ring_case_<file>
ring_case: $(RING_SIM)
	@test -n "$(RING_CASES)" || { echo "FAIL: ring_case (no dv/tests/cases/pool_*.txt to replay)"; exit 1; }
	@fail=0; for f in $(RING_CASES); do \
	  n=$$(basename $$f .txt); \
	  $(call run_test,ring_case_$$n,$(RING_SIM) +test=case +case=$$f +seed=$(RING_SEEDS_case)) || fail=1; \
	done; exit $$fail
