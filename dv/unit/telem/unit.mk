TELEM_BUILD := $(BUILD)/unit_telem
FIR_BUILD   := $(BUILD)/unit_fir
TELEM_RTL   := rtl/pkg/tq_pkg.sv rtl/if/*.sv -f rtl/telem/telem.f
TELEM_CHK   := rtl/chk/tq_telem_chk.sv rtl/chk/tq_telem_bind.sv
TELEM_TB     = $(UNIT_TB_COMMON) dv/unit/telem/telem_ref_pkg.sv dv/unit/telem/tb_telem.sv
TELEM_SEEDS := 1 2 3 4

# Assertion errors are counted by the checker and reported by the testbench at the end of the run
TELEM_RUN_ARGS := +verilator+error+limit+1000

# SciPy 1.18.1 needs Python 3.12 or later, so the first such interpreter on the path builds the venv
FIR_PYENV   := $(BUILD)/pyenv
FIR_BASE_PY  = $(shell for p in python3 python3.13 python3.12; do \
                 $$p -c 'import sys; sys.exit(sys.version_info < (3, 12))' 2>/dev/null && \
                 { command -v $$p; break; }; done)
FIR_SEEDS   := 1 2

UNIT_TESTS += test_telem test_fir
.PHONY: test_telem test_fir lint_telem

test_telem:
	mkdir -p $(TELEM_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_telem -Mdir $(TELEM_BUILD) -o sim \
	  $(TELEM_RTL) $(TELEM_CHK) $(TELEM_TB)
	@$(call unit_seeds,test_telem,$(TELEM_SEEDS),$(TELEM_BUILD)/sim +seed=$$seed $(TELEM_RUN_ARGS) \
	  +verilator+coverage+file+$(TELEM_BUILD)/coverage_$$seed.dat); \
	exit $$status

$(FIR_PYENV)/.scipy-1.18.1:
	@test -n "$(FIR_BASE_PY)" || \
	  { echo "FAIL: test_fir (no Python 3.12 or later for SciPy 1.18.1)"; exit 1; }
	rm -rf $(FIR_PYENV)
	$(FIR_BASE_PY) -m venv --system-site-packages $(FIR_PYENV)
	$(FIR_PYENV)/bin/python -m pip install --quiet scipy==1.18.1 || \
	  { echo "FAIL: test_fir (SciPy 1.18.1 could not be installed)"; exit 1; }
	$(FIR_PYENV)/bin/python -c 'import scipy.signal' || \
	  { echo "FAIL: test_fir (SciPy cannot be imported)"; exit 1; }
	touch $@

test_fir: $(FIR_PYENV)/.scipy-1.18.1
	mkdir -p $(FIR_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_fir -Mdir $(FIR_BUILD) -o sim \
	  rtl/pkg/tq_pkg.sv -f rtl/telem/telem.f $(UNIT_TB_COMMON) dv/unit/telem/tb_fir.sv
	@$(call unit_seeds,test_fir,$(FIR_SEEDS),bash -c \
	  "$(FIR_BUILD)/sim +seed=$$seed +log=$(FIR_BUILD)/fir_$$seed.txt \
	    +verilator+coverage+file+$(FIR_BUILD)/coverage_$$seed.dat && \
	   $(FIR_PYENV)/bin/python dv/unit/telem/fir_check.py $(FIR_BUILD)/fir_$$seed.txt \
	     rtl/telem/tq_fir_coef_pkg.sv"); \
	exit $$status

lint_telem: lint_common
	$(VERILATOR) --lint-only -Wall --top-module tq_telem dv/unit/telem/lint.vlt \
	  $(TELEM_RTL) $(TELEM_CHK)
	$(SLANG) -Wextra -Werror --allow-toplevel-iface-ports --top tq_telem $(TELEM_RTL) $(TELEM_CHK)
