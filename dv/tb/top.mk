TOP_DIR      := $(BUILD)/top
TOP_SIM      := $(TOP_DIR)/sim
TOP_LOGS     := $(TEST_LOGS)
TOP_TB_SRCS  := dv/env/apb/tq_apb_if.sv dv/env/apb/tq_apb_pkg.sv dv/env/cmd/tq_cmd_if.sv dv/env/pwr/tq_pwr_if.sv \
                dv/env/pool/tq_ring_if.sv \
                dv/env/cmd/tq_cmd_env_pkg.sv dv/env/pwr/tq_pwr_env_pkg.sv dv/tb/tq_top_tests.sv \
                dv/tb/tq_ref_tests.sv \
                dv/tb/tq_pwr_tests.sv dv/tb/tq_stats_tests.sv dv/tb/tq_therm_tests.sv dv/tb/tb_top.sv
TOP_DEPS     := $(TOP_TB_SRCS) $(wildcard dv/env/*/*.svh dv/env/*/*.sv) \
                $(wildcard rtl/*/*.sv rtl/*.f rtl/*/*.f)
TOP_CASES    := $(wildcard dv/tests/cases/*.txt)

# SEEDS OF EVERY TEST
TOP_SEEDS_path_random       := 1 2 3 4 5 6
TOP_SEEDS_faw_boundary      := 1 2
TOP_SEEDS_width_hold_replay := 1 2
TOP_SEEDS_reset_mid_traffic := 1 2
TOP_SEEDS_self_refresh_exit := 1
TOP_SEEDS_decode_classes    := 1
TOP_SEEDS_transparency      := 1 2 3
TOP_SEEDS_throughput        := 1
TOP_SEEDS_act_limits        := 1 2
TOP_SEEDS_min_share         := 1 2
TOP_SEEDS_split_r4          := 1 2
TOP_SEEDS_zero_budget       := 1 2
TOP_SEEDS_bw_cap            := 1 2
TOP_SEEDS_mode_change       := 1
TOP_SEEDS_starve            := 1 2
TOP_SEEDS_transparency_modes := 1 2
TOP_SEEDS_throttle_caps     := 1 2
TOP_SEEDS_throttle_credit   := 1 2

TOP_NAMES := path_random faw_boundary width_hold_replay reset_mid_traffic self_refresh_exit \
             decode_classes transparency throughput act_limits min_share split_r4 zero_budget \
             bw_cap mode_change starve transparency_modes throttle_caps \
             throttle_credit
TOP_TARGETS := $(addprefix test_top_,$(TOP_NAMES))
TOP_TESTS += $(TOP_TARGETS) test_top_delayed

TOP_RUN_ARGS = +case_index=$(TOP_DIR)/cases.txt +verilator+rand+reset+2

.PHONY: $(TOP_TARGETS) test_top_delayed top_sim top_cov

top_sim: $(TOP_SIM)

# $(call top_build,folder,extra options) builds tb_top with the design and its bound checkers
top_build = $(VERILATOR) $(VL_SIM_FLAGS) $(2) --top-module tb_top -Mdir $(1) -o sim \
	  -f $(RTL_F) -f $(CHK_F) +incdir+dv/env/cmd +incdir+dv/env/apb +incdir+dv/env/pwr $(TOP_TB_SRCS)

# $(call top_runs,test,seeds) runs the test once per seed; a mutant run stops at the first failure
top_runs = fail=0; for s in $(2); do \
	  run="$(TOP_SIM) +test=$(1) +seed=$$s +verilator+seed+$$s $(TOP_RUN_ARGS) \
	       +verilator+coverage+file+$(TOP_DIR)/cov/$(1)_$$s.dat"; \
	  scripts/run_test.sh $(TOP_LOGS) top_$(1)_$$s $$run || { fail=1; test -z "$$MUTANT_RUN" || break; }; \
	done; exit $$fail

$(TOP_SIM): VL_GROUPS := 2
$(TOP_SIM): $(TOP_DEPS)
	@mkdir -p $(TOP_DIR)
	$(call top_build,$(TOP_DIR),--coverage-line)

$(TOP_DIR)/cases.txt: $(TOP_CASES)
	@mkdir -p $(TOP_DIR)
	@printf '%s\n' $(notdir $(TOP_CASES)) > $@

# One run per seed, named top_<test>_<seed>
$(TOP_TARGETS): test_top_%: $(TOP_SIM) $(TOP_DIR)/cases.txt
	@mkdir -p $(TOP_LOGS) $(TOP_DIR)/cov
	@$(call top_runs,$*,$(TOP_SEEDS_$*))

# COMMANDS DELAYED WITH NO LIMIT BINDING
# ref.mk, pwr.mk, stats.mk and therm.mk add their tests to TOP_TESTS after this file is read, so
# the prerequisites of test_top_delayed are expanded a second time, when every file is in.
top_seeds        = $(strip $(TOP_SEEDS_$(1)) $(REF_SEEDS_$(1)))
TOP_SUMMED_TESTS = $(filter-out test_top_delayed,$(filter test_top_%,$(TOP_TESTS)))
TOP_SUMMED_NAMES = $(TOP_SUMMED_TESTS:test_top_%=%)
TOP_SUMMED_RUNS  = $(foreach t,$(TOP_SUMMED_NAMES),$(addprefix $(t):,$(call top_seeds,$(t))))
TOP_UNSEEDED     = $(foreach t,$(TOP_SUMMED_NAMES),$(if $(call top_seeds,$(t)),,$(t)))

.SECONDEXPANSION:

# Logs are read by name, so a stale log of a test or seed no longer in the lists is never counted.
# A known failure that stops before its summary line is left out and counted.
test_top_delayed: $$(TOP_SUMMED_TESTS)
	@known=$${KNOWN_ISSUES:-dv/known_issues.txt}; total=0; exact=0; unchecked=0; left=0; bad=""; \
	for t in $(TOP_UNSEEDED); do bad="$$bad $$t(no seed list)"; done; \
	for run in $(TOP_SUMMED_RUNS); do \
	  test=$${run%:*}; seed=$${run#*:}; name=top_$${test}_$$seed; log=$(TOP_LOGS)/$$name.log; \
	  if [ ! -f "$$log" ]; then bad="$$bad $$name(no log)"; continue; fi; \
	  lines=$$(grep -E "^SUMMARY $$test seed=$$seed .*delayed=" "$$log"); \
	  count=$$(printf '%s' "$$lines" | grep -c '^'); \
	  if [ "$$count" -eq 0 ] && [ -f "$$known" ] && cut -f1 "$$known" | grep -qxF "$$name"; then \
	    left=$$((left + 1)); continue; \
	  fi; \
	  if [ "$$count" -ne 1 ]; then bad="$$bad $$name($$count summary lines)"; continue; fi; \
	  d=$$(printf '%s\n' "$$lines" | sed 's/.* delayed=\([^ ]*\).*/\1/'); \
	  case "$$d" in \
	    unchecked) unchecked=$$((unchecked + 1)) ;; \
	    ''|*[!0-9]*) bad="$$bad $$name(delayed=$$d)" ;; \
	    *) total=$$((total + d)); exact=$$((exact + 1)) ;; \
	  esac; \
	done; \
	runs="$$exact runs, $$unchecked not cycle-exact, $$left known failures without a summary"; \
	if [ -n "$$bad" ]; then echo "FAIL: top_delayed (missing or unparsable:$$bad)"; exit 1; \
	elif [ $$exact -eq 0 ]; then echo "FAIL: top_delayed (no cycle-exact run to sum)"; exit 1; \
	elif [ $$total -ne 0 ]; then echo "FAIL: top_delayed (delayed=$$total over $$runs)"; exit 1; \
	else echo "PASS: top_delayed (delayed=$$total over $$runs)"; fi

top_cov:
	verilator_coverage --write $(TOP_DIR)/cov/merged.dat $(TOP_DIR)/cov/*_*.dat
	verilator_coverage --annotate $(TOP_DIR)/cov/annotate $(TOP_DIR)/cov/merged.dat | tail -n 3
