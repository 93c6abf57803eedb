REF_BUILD    := $(BUILD)/unit_ref
REF_RTL      := rtl/pkg/tq_pkg.sv rtl/csr/tq_csr_pkg.sv rtl/if/*.sv -f rtl/ref/ref.f
REF_CHK      := rtl/chk/tq_ref_guard_chk.sv rtl/chk/tq_ref_guard_bind.sv
REF_TB        = $(UNIT_TB_COMMON) dv/unit/ref/ref_tb_if.sv \
                dv/unit/ref/ref_guard_model_pkg.sv dv/unit/ref/ref_tb_pkg.sv dv/unit/ref/tb_ref.sv
REF_SEEDS    := 1 2 3 4

# The testbench counts checker failures itself, so every run goes on to its summary line
REF_RUN_ARGS  = +verilator+error+limit+1000 +verilator+coverage+file+$(REF_BUILD)/coverage_$(1).dat

UNIT_TESTS += test_ref
.PHONY: test_ref lint_ref

test_ref:
	mkdir -p $(REF_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_ref -Mdir $(REF_BUILD) -o sim \
	  $(REF_RTL) $(REF_CHK) $(REF_TB)
	@$(call unit_seeds,test_ref,$(REF_SEEDS),$(REF_BUILD)/sim +seed=$$seed \
	  $(call REF_RUN_ARGS,$$seed)); \
	exit $$status

lint_ref: lint_common
	$(VERILATOR) --lint-only -Wall --top-module tq_ref_guard dv/unit/ref/lint.vlt $(REF_RTL) $(REF_CHK)
	$(SLANG) -Wextra -Werror --allow-toplevel-iface-ports --top tq_ref_guard $(REF_RTL) $(REF_CHK)
