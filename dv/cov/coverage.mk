COV_DIR        := $(BUILD)/cov
COV_SIM        := $(COV_DIR)/sim
COV_DATA       := $(COV_DIR)/data
COV_MERGED     := $(COV_DIR)/merged.dat
COV_JOBS       ?= 2
COV_TARGET     ?= 90
COV_EXCLUSIONS := dv/cov/exclusions.txt
COV_GROUPS     := dv/cov/cover_points.txt
VL_COVERAGE    ?= verilator_coverage

# RUNS IN THE COVERAGE SET
# One seed of every top-level test, two more path_random profiles and the second
# reset_mid_traffic seed, which alone resets with 5 to 8 commands in flight. The longest runs
# come first so that the last job to start is a short one. pwr_cap is left out while it is a known
# failure, because a failed run writes no coverage data.
COV_RUNS := stats_access:1 pwr_corner_stuck:1 pwr_thermal:1 mode_change:1 \
            pwr_corner_ref:1 pwr_pd_hint:1 min_share:1 zero_budget:1 ref_throttle_modes:1 \
            act_limits:1 split_r4:1 bw_cap:1 starve:1 pwr_fallback:2 pwr_emergency:1 \
            path_random:1 path_random:3 path_random:4 transparency:2 transparency_modes:1 \
            faw_boundary:1 width_hold_replay:2 reset_mid_traffic:1 reset_mid_traffic:2 \
            self_refresh_exit:1 decode_classes:1 throughput:1 \
            ref_pullin:1 ref_urgent_exempt:1 ref_raa:1 ref_watchdog:1 ref_temperature:1 ref_reset:1 \
            stats_counters:1 stats_wrap:1 stats_telem:1 stats_log:2 stats_irq:1 stats_reset:1

COV_RUN_CMD = scripts/run_test.sh $(TEST_LOGS) cov_$$1_$$2 $(COV_SIM) +test=$$1 +seed=$$2 \
              +verilator+seed+$$2 $(TOP_RUN_ARGS) +verilator+coverage+file+$(COV_DATA)/$$1_$$2.dat

.PHONY: coverage cov_sim

cov_sim: $(COV_SIM)

$(COV_SIM): $(TOP_DEPS)
	@mkdir -p $(COV_DIR)
	$(VERILATOR) $(VL_SIM_FLAGS) --coverage-line --top-module tb_top -Mdir $(COV_DIR) -o sim \
	  -f $(RTL_F) -f $(CHK_F) +incdir+dv/env/cmd +incdir+dv/env/apb +incdir+dv/env/pwr $(TOP_TB_SRCS)

# A failed run leaves no data file, so the figures are still printed but the target fails.
coverage: $(COV_SIM) $(TOP_DIR)/cases.txt
	@rm -rf $(COV_DATA) $(COV_MERGED) $(COV_DIR)/annotate; mkdir -p $(COV_DATA) $(TEST_LOGS)
	@start=$$(date +%s); status=0; \
	printf '%s\n' $(COV_RUNS) | tr ':' ' ' | \
	  xargs -P $(COV_JOBS) -L 1 bash -c '$(COV_RUN_CMD)' run || status=1; \
	echo "coverage runs took $$(( $$(date +%s) - start )) s"; \
	missing=; for r in $(COV_RUNS); do \
	  [ -s $(COV_DATA)/$${r/:/_}.dat ] || missing="$$missing $$r"; \
	done; \
	if [ -n "$$missing" ]; then echo "FAIL: coverage_runs (no data from$$missing)"; status=1; \
	else echo "PASS: coverage_runs ($(words $(COV_RUNS)) runs)"; fi; \
	if ls $(COV_DATA)/*.dat > /dev/null 2>&1 && \
	   $(VL_COVERAGE) --write $(COV_MERGED) $(COV_DATA)/*.dat; then \
	  $(VL_COVERAGE) --annotate $(COV_DIR)/annotate --annotate-min 1 $(COV_MERGED) > /dev/null; \
	  python3 dv/cov/cov_check.py $(COV_MERGED) --exclusions $(COV_EXCLUSIONS) \
	    --groups $(COV_GROUPS) --target $(COV_TARGET) --report $(COV_DIR)/report.txt || status=1; \
	else \
	  echo "FAIL: coverage_merge ($(VL_COVERAGE) could not merge $(COV_DATA))"; status=1; \
	fi; \
	exit $$status
