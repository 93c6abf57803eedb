LOOPCHK_BUILD := $(BUILD)/unit_loopchk
LOOPCHK_FILES  = rtl/pkg/tq_pkg.sv -f rtl/if/if.f -f rtl/lib/lib.f rtl/csr/tq_csr_pkg.sv \
                 -f rtl/loop/loop.f +incdir+dv/unit/loop $(UNIT_TB_COMMON) \
                 dv/unit/loopchk/tb_loopchk.sv
LOOPCHK_SEEDS := 1 2 3 4 5 6

UNIT_TESTS += test_loopchk
.PHONY: test_loopchk

# Each seed logs every cycle, and the NumPy model and its variants replay the log
test_loopchk:
	mkdir -p $(LOOPCHK_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_loopchk -Mdir $(LOOPCHK_BUILD) -o sim $(LOOPCHK_FILES)
	@$(call unit_seeds,test_loopchk,$(LOOPCHK_SEEDS),dv/unit/loopchk/run_loopchk.sh \
	  $(LOOPCHK_BUILD)/sim $$seed $(LOOPCHK_BUILD)/loop_$$seed.csv); \
	exit $$status
