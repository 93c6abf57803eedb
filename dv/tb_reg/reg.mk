TOP_TESTS += test_reg

REG_DIR   := $(BUILD)/tb_reg
REG_FILES := dv/env/apb/tq_apb_if.sv dv/env/apb/tq_apb_pkg.sv dv/tb_reg/tq_reg_tb_if.sv \
             dv/tb_reg/tq_reg_test_pkg.sv dv/tb_reg/tb_reg_top.sv
REG_TESTS ?= reg_reset reg_access reg_sanitize reg_commit reg_reset_mid reg_stats
REG_SEEDS ?= 1 2 3

.PHONY: test_reg build_reg
build_reg:
	@mkdir -p $(REG_DIR)
	$(VERILATOR) $(VL_SIM_FLAGS) --timescale 1ns/1ps +incdir+dv/env/apb +incdir+dv/tb_reg \
	  --top-module tb_reg_top -Mdir $(REG_DIR) -o sim -f $(RTL_F) -f $(CHK_F) $(REG_FILES)

# Every test runs with every seed before the target fails
test_reg: build_reg
	@fail=0; \
	for t in $(REG_TESTS); do \
	  for s in $(REG_SEEDS); do \
	    scripts/run_test.sh $(TEST_LOGS) $${t}_$$s $(REG_DIR)/sim +test=$$t +seed=$$s \
	      +verilator+coverage+file+$(REG_DIR)/cov_$${t}_$$s.dat || { fail=1; test -z "$$MUTANT_RUN" || break; }; \
	  done; \
	done; \
	exit $$fail

# The statistics part alone, the target of the statistics unit's mutant rows
.PHONY: test_reg_stats
test_reg_stats: build_reg
	@fail=0; \
	for s in $(REG_SEEDS); do \
	  scripts/run_test.sh $(TEST_LOGS) reg_stats_only_$$s $(REG_DIR)/sim +test=reg_stats +seed=$$s \
	    +verilator+coverage+file+$(REG_DIR)/cov_reg_stats_only_$$s.dat || { fail=1; test -z "$$MUTANT_RUN" || break; }; \
	done; \
	exit $$fail
