TOP_TESTS += test_reg

REG_DIR   := $(BUILD)/tb_reg
REG_FILES := dv/env/apb/tq_apb_if.sv dv/env/apb/tq_apb_pkg.sv dv/tb_reg/tq_reg_tb_if.sv \
             dv/tb_reg/tq_reg_test_pkg.sv dv/tb_reg/tb_reg_top.sv
REG_TESTS ?= reg_reset reg_access reg_sanitize reg_commit reg_reset_mid reg_stats reg_credit reg_pool
REG_SEEDS ?= 1 2 3

# $(call reg_build,folder,extra options)
reg_build = $(VERILATOR) $(VL_SIM_FLAGS) $(2) --timescale 1ns/1ps +incdir+dv/env/apb +incdir+dv/tb_reg \
	  --top-module tb_reg_top -Mdir $(1) -o sim -f $(RTL_F) -f $(CHK_F) $(REG_FILES)

.PHONY: test_reg build_reg
build_reg: VL_GROUPS := 2
build_reg:
	@mkdir -p $(REG_DIR)
	$(call reg_build,$(REG_DIR))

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

# REGISTER TESTS AT THE REDUCED SIZES
# One seed of each, run by test_top_reduced (logs reduced_<test>_1). Registers of the rank slots
# with no rank are checked there.
RED_REG_DIR     := $(BUILD)/tb_reg_reduced
RED_REG_SIM     := $(RED_REG_DIR)/sim
RED_REG_TARGETS := $(addprefix test_reduced_,$(REG_TESTS))

.PHONY: $(RED_REG_TARGETS)

$(RED_REG_SIM): VL_GROUPS := 2
$(RED_REG_SIM): $(REG_FILES) $(wildcard dv/env/apb/*.svh dv/tb_reg/*.svh) $(wildcard rtl/*/*.sv rtl/*.f rtl/*/*.f) \
                syn/reduced.mk
	@mkdir -p $(RED_REG_DIR)
	$(call reg_build,$(RED_REG_DIR),$(RED_DEFINES))

$(RED_REG_TARGETS): test_reduced_%: $(RED_REG_SIM)
	@$(call run_test,reduced_$*_1,$(RED_REG_SIM) +test=$* +seed=1 \
	  +verilator+coverage+file+$(RED_REG_DIR)/cov_$*_1.dat)

test_top_reduced: $(RED_REG_TARGETS)
