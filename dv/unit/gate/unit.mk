GATE_BUILD      := $(BUILD)/unit_gate
GATE_RTL        := rtl/pkg/tq_pkg.sv rtl/if/*.sv -f rtl/gate/gate.f
GATE_CHK        := rtl/chk/tq_gate_model.sv rtl/chk/tq_gate_chk.sv rtl/chk/tq_gate_bind.sv
GATE_TB          = +incdir+dv/unit/gate $(UNIT_TB_COMMON) \
                   dv/unit/gate/tb_gate_pkg.sv dv/unit/gate/tb_gate.sv
GATE_SEEDS      := 1 2 3

# Case tables replayed at the gate: the protocol model's and the top-level hold and reset cases
GATE_CASES      := $(wildcard dv/tests/cases/protocol_*.txt) \
                   $(wildcard $(addprefix dv/tests/cases/,top_hold_alternates.txt top_hold_order.txt \
                     top_reset_rd_pre.txt top_faw_reset.txt top_decode_classes.txt))

# The model takes about 300 s of CPU to compile at -O1 and a run takes 7 s, so it is compiled at
# -O0 (about 190 s to build and 40 s a run).
# The DFG pass is off. Its temporaries are numbered over the whole design and declared in the
# shared header, so a mutant that ties a lane field to zero renumbers them and its copy recompiles
# every file. Without DFG the copy of M008 recompiles three files and takes 28 CPU s instead of 94
# (scripts/mutants_run.py), while a run is up to 5 % slower.
GATE_VL_FLAGS    = $(patsubst -O1,-O0,$(VL_SIM_FLAGS)) -fno-dfg

# Assertion errors are counted by the testbench, so every run goes on to its summary line
GATE_RUN_ARGS    = +verilator+error+limit+1000 +verilator+coverage+file+$(GATE_BUILD)/coverage_$(1).dat

UNIT_TESTS += test_gate
.PHONY: test_gate lint_gate

test_gate:
	mkdir -p $(GATE_BUILD)
	$(VERILATOR) $(GATE_VL_FLAGS) --top-module tb_gate -Mdir $(GATE_BUILD) -o sim \
	  $(GATE_RTL) $(GATE_CHK) $(GATE_TB)
	printf '%s\n' $(GATE_CASES) > $(GATE_BUILD)/cases.txt
	@$(call unit_seeds,test_gate,$(GATE_SEEDS),$(GATE_BUILD)/sim +seed=$$seed \
	  $(call GATE_RUN_ARGS,$$seed)); \
	if [ $$status -eq 0 ] || [ -z "$$MUTANT_RUN" ]; then \
	  scripts/run_test.sh $(TEST_LOGS) test_gate_seed4_illegal $(GATE_BUILD)/sim +seed=4 \
	    +tq_gate_illegal_offers +cases=$(GATE_BUILD)/cases.txt $(call GATE_RUN_ARGS,illegal) || status=1; \
	fi; \
	exit $$status

lint_gate: lint_common
	$(VERILATOR) --lint-only -Wall --top-module tq_gate dv/unit/gate/lint.vlt $(GATE_RTL) $(GATE_CHK)
	$(SLANG) --allow-toplevel-iface-ports --top tq_gate $(GATE_RTL) $(GATE_CHK)
