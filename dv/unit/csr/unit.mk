CSR_BUILD := $(BUILD)/unit_csr
CSR_RTL := rtl/pkg/tq_pkg.sv rtl/if/tq_cfg_if.sv rtl/if/tq_regbus_if.sv rtl/if/tq_telem_if.sv \
           rtl/if/tq_therm_if.sv rtl/if/tq_loop_if.sv $(shell cat rtl/csr/csr.f)
CSR_CHK := rtl/chk/tq_csr_chk.sv rtl/chk/tq_csr_bind.sv
CSR_TB := dv/unit/csr/tb_csr_ref.sv dv/unit/csr/tb_csr.sv
CSR_SEEDS ?= 1 2 3

# The generated code of this testbench takes about 480 s of CPU to compile at -O1, while a run takes
# 2 s, so the model is compiled at -O0 (about 220 s to build and 15 s a run).
CSR_VL_FLAGS  = $(patsubst -O1,-O0,$(VL_SIM_FLAGS))

# The reduced build of syn/reduced.mk, whose map has rank slots without a rank
CSR_RED_BUILD := $(BUILD)/unit_csr_reduced
CSR_RED_DEFINES = $(addprefix -D,$(TQ_REDUCED_DEFINES))

UNIT_TESTS += test_csr test_csr_reduced
.PHONY: test_csr test_csr_reduced lint_csr

test_csr:
	mkdir -p $(CSR_BUILD)
	python3 scripts/gen_regs_h.py --check
	$(CC) -std=c99 -Wall -Wextra -Werror -Isw dv/unit/csr/regs_dump.c -o $(CSR_BUILD)/regs_dump
	$(CSR_BUILD)/regs_dump > $(CSR_BUILD)/regs.txt
	$(VERILATOR) $(CSR_VL_FLAGS) --top-module tb_csr -Mdir $(CSR_BUILD) -o sim \
	  $(CSR_RTL) $(CSR_CHK) $(CSR_TB)
	@fail=0; for seed in $(CSR_SEEDS); do \
	  scripts/run_test.sh $(TEST_LOGS) test_csr_seed$$seed $(CSR_BUILD)/sim +seed=$$seed \
	    +regs=$(CSR_BUILD)/regs.txt +verilator+coverage+file+$(CSR_BUILD)/coverage_$$seed.dat || { fail=1; test -z "$$MUTANT_RUN" || break; }; \
	done; exit $$fail

lint_csr:
	$(VERILATOR) --lint-only -Wall dv/unit/csr/lint.vlt $(CSR_RTL) --top-module tq_csr
	$(VERILATOR) --lint-only -Wall dv/unit/csr/lint.vlt rtl/pkg/tq_pkg.sv rtl/chk/tq_csr_chk.sv \
	  --top-module tq_csr_chk
	$(SLANG) --allow-toplevel-iface-ports $(CSR_RTL) $(CSR_CHK) --top tq_csr

test_csr_reduced:
	mkdir -p $(CSR_RED_BUILD)
	@test -n "$(TQ_REDUCED_DEFINES)" || { echo "FAIL: test_csr_reduced (syn/reduced.mk not read)"; exit 1; }
	$(CC) -std=c99 -Wall -Wextra -Werror -Isw dv/unit/csr/regs_dump.c -o $(CSR_RED_BUILD)/regs_dump
	$(CSR_RED_BUILD)/regs_dump > $(CSR_RED_BUILD)/regs.txt
	$(VERILATOR) $(CSR_VL_FLAGS) $(CSR_RED_DEFINES) --top-module tb_csr -Mdir $(CSR_RED_BUILD) -o sim \
	  $(CSR_RTL) $(CSR_CHK) $(CSR_TB)
	@fail=0; for seed in $(CSR_SEEDS); do \
	  scripts/run_test.sh $(TEST_LOGS) test_csr_reduced_seed$$seed $(CSR_RED_BUILD)/sim +seed=$$seed \
	    +regs=$(CSR_RED_BUILD)/regs.txt +verilator+coverage+file+$(CSR_RED_BUILD)/coverage_$$seed.dat || { fail=1; test -z "$$MUTANT_RUN" || break; }; \
	done; exit $$fail
