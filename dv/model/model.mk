# MURPHI MODELS
RUMUR         ?= rumur
MODEL_CC      ?= cc
MODEL_TIMEOUT ?= 300
MODEL_SRC     := dv/model/gate_replay.m
MODEL_OUT     := $(BUILD)/model

# Each run is a model (MODEL_SRC unless <run>_SRC names another) with some
# constants changed (NAME=VALUE) and extra rumur options in <run>_RUMUR
MODEL_RUNS        := replay progress width
replay_SET        :=
progress_SET      := PROGRESS=true SKIPS=1 LIVE=false
width_SET         := NB=3 QD=2 PERMS=8 ORDERS=3 SKIPS=1 RESETS=0 LIVE=false

# Variants with a rule of the plan put back; each must give its counterexample
MODEL_VARIANTS    := hold_plan reset_plan rule5_plan
hold_plan_SET     := RENEW_HELD=false
hold_plan_EXPECT  := bank command overtook a refresh
reset_plan_SET    := RESET_RULE=false
reset_plan_EXPECT := bank command out of order
rule5_plan_SET    := RULE5=false PROGRESS=true SKIPS=1 LIVE=false
rule5_plan_EXPECT := bank stalled past the progress bound

# Budget pooling runs, each naming all four event budgets
POOL_SRC          := dv/model/pool.m
MODEL_RUNS        += pool_recall pool_loss pool_reset pool_reset_loss pool_reset_write \
                     pool_reset_enable pool_round5 pool_band pool_band_write pool_return
pool_recall_SET       := LOSSES=0 RESETS=0 DISABLES=1 WRITES=1
pool_loss_SET         := LOSSES=1 RESETS=0 DISABLES=1 WRITES=0
pool_reset_SET        := LOSSES=0 RESETS=2 DISABLES=0 WRITES=0
pool_reset_loss_SET   := LOSSES=1 RESETS=1 DISABLES=0 WRITES=0
pool_reset_write_SET  := LOSSES=0 RESETS=1 DISABLES=0 WRITES=1
pool_reset_enable_SET := LOSSES=0 RESETS=1 DISABLES=1 WRITES=0
pool_round5_SET       := ROUND=5 LEASE=6 LOSSES=1 RESETS=1 DISABLES=0 WRITES=0
pool_band_SET         := MEASURE=true LOSSES=1 RESETS=0 DISABLES=1 WRITES=0
pool_band_write_SET   := MEASURE=true LOSSES=0 RESETS=0 DISABLES=1 WRITES=1
pool_return_SET       := STEP=2 MAX_BORROW=4 LOSSES=0 RESETS=0 DISABLES=1 WRITES=1

MODEL_VARIANTS    += pool_lease_plan pool_disable_plan pool_master_reset_plan pool_regen_plan \
                     pool_recall_plan pool_epoch_plan pool_rejoin_plan pool_enable_spec \
                     pool_keep_plan pool_band_plan pool_return_spec
pool_lease_plan_SET           := LOSSES=1 RESETS=0 DISABLES=0 WRITES=0 RESTORE=LEASE
pool_lease_plan_EXPECT        := conservation sum exceeded
pool_disable_plan_SET         := LOSSES=0 RESETS=0 DISABLES=1 WRITES=0 DRAIN=false
pool_disable_plan_EXPECT      := conservation sum exceeded
pool_master_reset_plan_SET    := LOSSES=0 RESETS=1 DISABLES=0 WRITES=0 FIRST=LEASE+ROUND
pool_master_reset_plan_EXPECT := claim not carried by the token
pool_regen_plan_SET           := LOSSES=1 RESETS=0 DISABLES=0 WRITES=0 REGEN=LEASE+ROUND
pool_regen_plan_EXPECT        := claim not carried by the token
pool_recall_plan_SET          := LOSSES=0 RESETS=0 DISABLES=0 WRITES=0 RECALL=false
pool_recall_plan_EXPECT       := lender asking for its budget is never repaid
pool_epoch_plan_SET           := LOSSES=0 RESETS=2 DISABLES=0 WRITES=0 EPOCH_REJOIN=true SETTLE=24
pool_epoch_plan_EXPECT        := instance not back at its base in time
pool_rejoin_plan_SET          := LOSSES=0 RESETS=1 DISABLES=0 WRITES=0 REJOIN=false
pool_rejoin_plan_EXPECT       := conservation sum exceeded
pool_enable_spec_SET          := LOSSES=1 RESETS=0 DISABLES=1 WRITES=0 DRAIN_KEEPS_Q=false
pool_enable_spec_EXPECT       := conservation sum exceeded
pool_keep_plan_SET            := LOSSES=0 RESETS=0 DISABLES=1 WRITES=0 KEEP=false STALLS=2
pool_keep_plan_EXPECT         := draining borrower never hands back
pool_band_plan_SET            := LOSSES=0 RESETS=0 DISABLES=0 WRITES=0 MEASURE=true BAND=false
pool_band_plan_EXPECT         := instance wants back what it returned
pool_return_spec_SET          := LOSSES=0 RESETS=0 DISABLES=0 WRITES=0 STEP=2 RETURN_CAP=false
pool_return_spec_EXPECT       := own budget lent past H

# The pooling variants run on one thread, so that each gives the same trace in every run
$(foreach r,$(filter pool_%,$(MODEL_RUNS) $(MODEL_VARIANTS)),$(eval $(r)_SRC := $(POOL_SRC)))
$(foreach r,$(filter pool_%,$(MODEL_VARIANTS)),$(eval $(r)_RUMUR := --threads 1))

model_name  = $(word 1,$(subst =, ,$(1)))
model_value = $(word 2,$(subst =, ,$(1)))
model_sed   = $(foreach s,$(1),-e 's/^\(  $(call model_name,$(s)) *: *\)[^;]*;/\1$(call model_value,$(s));/')
model_chk   = $(foreach s,$(1),grep -q '^  $(call model_name,$(s)) *: *$(call model_value,$(s));' $(2) \
                || { echo "model $(3): constant $(s) not set"; exit 1; };)
model_src   = $(or $($(1)_SRC),$(MODEL_SRC))

# Build and run one model: $(1) run name. The verifier log stays in $(MODEL_OUT).
define model_build
	@mkdir -p $(MODEL_OUT)
	@sed -e '' $(call model_sed,$($(1)_SET)) $(call model_src,$(1)) > $(MODEL_OUT)/$(1).m
	@$(call model_chk,$($(1)_SET),$(MODEL_OUT)/$(1).m,$(1))
	@$(RUMUR) --quiet $($(1)_RUMUR) --output $(MODEL_OUT)/$(1).c $(MODEL_OUT)/$(1).m
	@$(MODEL_CC) -O2 -mcx16 -o $(MODEL_OUT)/$(1) $(MODEL_OUT)/$(1).c -lpthread
	@timeout $(MODEL_TIMEOUT) $(MODEL_OUT)/$(1) > $(MODEL_OUT)/$(1).log 2>&1; \
	  echo $$? > $(MODEL_OUT)/$(1).rc
endef

model_stats = sed -n 's/^[[:space:]]*\([0-9]*\) states, \([0-9]*\) rules fired in \([0-9]*\)s\./\1 states, \2 rules, \3 s/p' \
                $(MODEL_OUT)/$(1).log

.PHONY: model $(addprefix model-,$(MODEL_RUNS) $(MODEL_VARIANTS))

model: $(addprefix model-,$(MODEL_RUNS) $(MODEL_VARIANTS))

$(addprefix model-,$(MODEL_RUNS)): model-%:
	$(call model_build,$*)
	@rc=$$(cat $(MODEL_OUT)/$*.rc); stats=$$($(call model_stats,$*)); \
	if [ "$$rc" = 124 ]; then echo "model $*: FAIL, no result within $(MODEL_TIMEOUT) s"; exit 1; fi; \
	if [ "$$rc" != 0 ] || ! grep -q 'No error found' $(MODEL_OUT)/$*.log; then \
	  echo "model $*: FAIL ($$stats)"; grep -A2 'error trace for' $(MODEL_OUT)/$*.log; \
	  grep 'not hit' $(MODEL_OUT)/$*.log; exit 1; fi; \
	echo "model $*: PASS ($$stats)"

$(addprefix model-,$(MODEL_VARIANTS)): model-%:
	$(call model_build,$*)
	@rc=$$(cat $(MODEL_OUT)/$*.rc); stats=$$($(call model_stats,$*)); \
	if [ "$$rc" = 124 ]; then echo "model $*: FAIL, no result within $(MODEL_TIMEOUT) s"; exit 1; fi; \
	if grep -q '$($*_EXPECT)' $(MODEL_OUT)/$*.log; then \
	  echo "model $*: counterexample found as expected ($$stats)"; \
	else echo "model $*: FAIL, expected \"$($*_EXPECT)\""; exit 1; fi
