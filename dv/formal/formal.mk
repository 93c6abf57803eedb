FORMAL_BUILD := $(BUILD)/formal
SBY          ?= sby

# sby exits nonzero on a time-out or an undecided proof, so run_test.sh reports it as a failure
formal_run    = scripts/run_test.sh $(TEST_LOGS) formal_$(1) $(SBY) -f -d $(FORMAL_BUILD)/$(1) $(2)

.PHONY: formal formal_faw formal_order formal_refresh

formal_faw:
	@mkdir -p $(FORMAL_BUILD)
	@$(call formal_run,faw,dv/formal/faw.sby)

formal_order:
	@mkdir -p $(FORMAL_BUILD)
	@$(call formal_run,order,dv/formal/order.sby)

formal_refresh:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; \
	$(call formal_run,refresh_guard,dv/formal/refresh.sby guard) || status=1; \
	$(call formal_run,refresh_gate,dv/formal/refresh.sby gate) || status=1; \
	exit $$status

formal:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; \
	$(call formal_run,faw,dv/formal/faw.sby) || status=1; \
	$(call formal_run,order,dv/formal/order.sby) || status=1; \
	$(call formal_run,refresh_guard,dv/formal/refresh.sby guard) || status=1; \
	$(call formal_run,refresh_gate,dv/formal/refresh.sby gate) || status=1; \
	exit $$status
