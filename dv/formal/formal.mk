FORMAL_BUILD := $(BUILD)/formal
SBY          ?= sby

# sby exits nonzero on a time-out or an undecided proof, so run_test.sh reports it as a failure.
# formal_result.sh then prints the method, depth and time, and fails only when it finds no result.
# The old result is removed first, so a run that never starts cannot show it.
formal_run    = { rm -rf $(FORMAL_BUILD)/$(1); \
                  scripts/run_test.sh $(TEST_LOGS) formal_$(1) $(SBY) -f -d $(FORMAL_BUILD)/$(1) $(2); \
                  run_status=$$?; \
                  dv/formal/formal_result.sh formal_$(1) $(FORMAL_BUILD)/$(1) || run_status=1; \
                  test $$run_status -eq 0; }

.PHONY: formal formal_faw formal_order formal_refresh formal_pool formal_tenant

formal_faw:
	@mkdir -p $(FORMAL_BUILD)
	@$(call formal_run,faw,dv/formal/faw.sby)

formal_order:
	@mkdir -p $(FORMAL_BUILD)
	@$(call formal_run,order,dv/formal/order.sby)

formal_refresh:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; $(formal_refresh_runs); exit $$status

# Each pool task assumes what the tasks before it prove, so all must pass. The reach run must fail
# its one assertion to pass, so formal_result.sh, which reads proofs, is not run on it.
formal_pool_reach = { rm -rf $(FORMAL_BUILD)/pool_reach; \
                      scripts/run_test.sh $(TEST_LOGS) formal_pool_reach \
                        $(SBY) -f -d $(FORMAL_BUILD)/pool_reach dv/formal/pool.sby reach; }

# Each run sets status on failure and the next one still runs
formal_refresh_runs = $(call formal_run,refresh_guard,dv/formal/refresh.sby guard) || status=1; \
	$(call formal_run,refresh_raa_0_0,dv/formal/refresh.sby raa_0_0) || status=1; \
	$(call formal_run,refresh_raa_0_1,dv/formal/refresh.sby raa_0_1) || status=1; \
	$(call formal_run,refresh_raa_1_0,dv/formal/refresh.sby raa_1_0) || status=1; \
	$(call formal_run,refresh_raa_1_1,dv/formal/refresh.sby raa_1_1) || status=1; \
	$(call formal_run,refresh_gate,dv/formal/refresh.sby gate) || status=1
formal_pool_runs = $(call formal_run,pool_unit,dv/formal/pool.sby unit) || status=1; \
	$(call formal_run,pool_track,dv/formal/pool.sby track) || status=1; \
	$(call formal_run,pool_share,dv/formal/pool.sby share) || status=1; \
	$(call formal_run,pool_balance,dv/formal/pool.sby balance) || status=1; \
	$(call formal_run,pool_lemma,dv/formal/pool.sby lemma) || status=1; \
	$(call formal_run,pool_sum,dv/formal/pool.sby sum) || status=1; \
	$(formal_pool_reach) || status=1

formal_pool:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; $(formal_pool_runs); exit $$status

# The tenant reach runs are bounded checks that must fail their one assertion, like the pool's.
# Each rule runs on the four-tenant build and on the default build of eight tenants.
formal_tenant_reach = { rm -rf $(FORMAL_BUILD)/tenant_$(1); \
                        scripts/run_test.sh $(TEST_LOGS) formal_tenant_$(1) \
                          $(SBY) -f -d $(FORMAL_BUILD)/tenant_$(1) dv/formal/tenant.sby $(1); }

formal_tenant_runs = $(call formal_run,tenant_step,dv/formal/tenant.sby step) || status=1; \
	$(call formal_run,tenant_window,dv/formal/tenant.sby window) || status=1; \
	$(call formal_tenant_reach,reach) || status=1; \
	$(call formal_run,tenant_step_eight,dv/formal/tenant.sby step_eight) || status=1; \
	$(call formal_run,tenant_window_eight,dv/formal/tenant.sby window_eight) || status=1; \
	$(call formal_tenant_reach,reach_eight) || status=1

formal_tenant:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; $(formal_tenant_runs); exit $$status

formal:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; \
	$(call formal_run,faw,dv/formal/faw.sby) || status=1; \
	$(call formal_run,order,dv/formal/order.sby) || status=1; \
	$(formal_refresh_runs); \
	$(formal_pool_runs); \
	$(formal_tenant_runs); \
	exit $$status

# Row-hammer steering: the hot-activate bound at full register ranges, the bound as written with
# RH_GAP up to 15, RH_BURST up to 7 and intervals under 1,023 cycles, and a bounded reach run that
# must fail its one assertion.
# make formal takes formal_rh as a prerequisite, so a failed proof fails make formal.
formal_rh_reach = { rm -rf $(FORMAL_BUILD)/rh_reach; \
                    scripts/run_test.sh $(TEST_LOGS) formal_rh_reach \
                      $(SBY) -f -d $(FORMAL_BUILD)/rh_reach dv/formal/rh.sby reach; }

formal_rh_runs = $(call formal_run,rh_bound,dv/formal/rh.sby bound) || status=1; \
	$(call formal_run,rh_claim,dv/formal/rh.sby claim) || status=1; \
	$(formal_rh_reach) || status=1

.PHONY: formal_rh

formal_rh:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; $(formal_rh_runs); exit $$status

formal: formal_rh
