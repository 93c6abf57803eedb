TOP_DIR      := $(BUILD)/top
TOP_SIM      := $(TOP_DIR)/sim
TOP_LOGS     := $(TEST_LOGS)
TOP_TB_SRCS  := dv/env/apb/tq_apb_if.sv dv/env/apb/tq_apb_pkg.sv dv/env/cmd/tq_cmd_if.sv dv/env/pwr/tq_pwr_if.sv \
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

TOP_NAMES := path_random faw_boundary width_hold_replay reset_mid_traffic self_refresh_exit \
             decode_classes transparency throughput act_limits min_share split_r4 zero_budget \
             bw_cap mode_change starve transparency_modes
TOP_TARGETS := $(addprefix test_top_,$(TOP_NAMES))
TOP_TESTS += $(TOP_TARGETS) test_top_delayed

# Units that the top still ties to their idle values, read from its tie-off lines; the reference
# model gives open permits for them
TOP_IDLE_budget   := budget_if.rank_ok
TOP_IDLE_cas      := cas_if.rd_allow
TOP_IDLE_ref      := ref_if.act_block
TOP_IDLE_combiner := limit_if.rank_act_limit
TOP_IDLE_thermal  := therm_if.emergency
TOP_IDLE_ARGS = $(foreach u,budget cas ref combiner thermal,\
                  $(if $(shell grep -E '^\s*assign\s+$(TOP_IDLE_$(u))\s*=' rtl/top/tq_top.sv),+idle_$(u)))

TOP_RUN_ARGS = +case_index=$(TOP_DIR)/cases.txt +verilator+rand+reset+2 $(strip $(TOP_IDLE_ARGS))

.PHONY: $(TOP_TARGETS) test_top_delayed top_sim top_cov

top_sim: $(TOP_SIM)

$(TOP_SIM): $(TOP_DEPS)
	@mkdir -p $(TOP_DIR)
	$(VERILATOR) $(VL_SIM_FLAGS) --coverage-line --top-module tb_top -Mdir $(TOP_DIR) -o sim \
	  -f $(RTL_F) -f $(CHK_F) +incdir+dv/env/cmd +incdir+dv/env/apb +incdir+dv/env/pwr $(TOP_TB_SRCS)

$(TOP_DIR)/cases.txt: $(TOP_CASES)
	@mkdir -p $(TOP_DIR)
	@printf '%s\n' $(notdir $(TOP_CASES)) > $@

# One run per seed, named top_<test>_<seed>
$(TOP_TARGETS): test_top_%: $(TOP_SIM) $(TOP_DIR)/cases.txt
	@mkdir -p $(TOP_LOGS) $(TOP_DIR)/cov
	@fail=0; for s in $(TOP_SEEDS_$*); do \
	  run="$(TOP_SIM) +test=$* +seed=$$s +verilator+seed+$$s $(TOP_RUN_ARGS) \
	       +verilator+coverage+file+$(TOP_DIR)/cov/$*_$$s.dat"; \
	  scripts/run_test.sh $(TOP_LOGS) top_$*_$$s $$run || { fail=1; test -z "$$MUTANT_RUN" || break; }; \
	done; exit $$fail

# Commands delayed with no throttle binding, over every run of the suite
test_top_delayed: $(TOP_TARGETS)
	@total=0; runs=0; for f in $(TOP_LOGS)/top_*.log; do \
	  d=$$(sed -n 's/^SUMMARY .* delayed=\([0-9]*\).*/\1/p' $$f | head -n1); \
	  [ -n "$$d" ] || continue; total=$$((total + d)); runs=$$((runs + 1)); \
	done; \
	if [ $$total -eq 0 ] && [ $$runs -gt 0 ]; then echo "PASS: top_delayed (delayed=$$total over $$runs runs)"; \
	else echo "FAIL: top_delayed (delayed=$$total over $$runs runs)"; exit 1; fi

top_cov:
	verilator_coverage --write $(TOP_DIR)/cov/merged.dat $(TOP_DIR)/cov/*_*.dat
	verilator_coverage --annotate $(TOP_DIR)/cov/annotate $(TOP_DIR)/cov/merged.dat | tail -n 3
