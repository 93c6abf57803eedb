STA        ?= sta
PYTHON     ?= python3
MUTANT_JOBS ?= 4

SYNTH_DIR  := $(BUILD)/synth
PNR_DIR    := $(BUILD)/pnr
CLOCK_PS   := 3125

# LINT
VL_LINT    = $(VERILATOR) --lint-only -Wall --top-module $(TOP) -Mdir $(BUILD)/lint/$@ syn/lint_waivers.vlt
SLANG_LINT = $(SLANG) --top $(TOP) -Wextra -Werror

LINT_CHECKS := lint_verilator_design lint_verilator_checkers lint_slang_design lint_slang_checkers
.PHONY: $(LINT_CHECKS)

lint: $(LINT_CHECKS)

lint_verilator_design:
	@$(call run_test,$@,$(VL_LINT) -f $(RTL_F))

lint_verilator_checkers:
	@$(call run_test,$@,$(VL_LINT) -f $(RTL_F) -f $(CHK_F))

lint_slang_design:
	@$(call run_test,$@,$(SLANG_LINT) -f $(RTL_F))

lint_slang_checkers:
	@$(call run_test,$@,$(SLANG_LINT) -f $(RTL_F) -f $(CHK_F))

# ELABORATION
elab:
	@$(call run_test,$@,env TOP=$(TOP) RTL_F=$(RTL_F) TMPDIR=/tmp $(YOSYS) -q -c syn/elab.tcl)
	@sed -n '/^elab /,/check problems/p' $(TEST_LOGS)/elab.log

# SYNTHESIS AND TIMING
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS := $(addprefix $(SYNTH_DIR)/lib/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib \
                INVBUF_RVT_SS_nldm_220122.lib OA_RVT_SS_nldm_211120.lib \
                SIMPLE_RVT_SS_nldm_211120.lib SEQ_RVT_SS_nldm_220123.lib)
# The event log of tq_stats is the platform's 64 x 64 register file (rtl/lib/tq_ram_2p.sv). Its
# liberty view is read in place, so synthesis keeps the macro as a black box with timing. A
# simulation of a netlist takes the model of the macro.
MACRO_LIBS   = $(ASAP7_LIB_DIR)/fakeregfile_64x64.lib
MACRO_MODELS = rtl/lib/tq_regfile_64x64_model.sv
TIMING_SECTIONS := "Cell count" "Setup WNS and TNS" "Hold worst slack" "Worst 10 setup paths" \
                   "Decision to permit loop" "Decision into the energy credit"

$(SYNTH_DIR)/lib/%.lib:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(@D)
	@if [ -f $(ASAP7_LIB_DIR)/$*.lib.gz ]; then gunzip -c $(ASAP7_LIB_DIR)/$*.lib.gz > $@; \
	else cp $(ASAP7_LIB_DIR)/$*.lib $@; fi

# make synth times the full-size block and the reduced build that make pnr lays out, and runs a
# hierarchical synthesis of the full-size block for the cell count of every unit.
include syn/reduced.mk

# $(call synth_run,folder,defines,hierarchical)
synth_run = env TOP=$(TOP) RTL_F=$(RTL_F) LIBS="$(SYNTH_LIBS)" MACRO_LIBS="$(MACRO_LIBS)" \
	  CLOCK_PS=$(CLOCK_PS) OUT=$(1) DEFINES="$(2)" HIER=$(3) TMPDIR=/tmp \
	  $(YOSYS) -q -l $(1)/synth.log -c syn/synth.tcl

# $(call sta_run,folder) times a flat netlist and checks that every report section is there
define sta_run
	env TOP=$(TOP) LIBS="$(SYNTH_LIBS) $(MACRO_LIBS)" NETLIST=$(1)/$(TOP).v SDC=syn/tq.sdc \
	  REPORT=$(1)/timing.rpt $(STA) -no_init -no_splash -exit syn/sta.tcl > $(1)/sta.log 2>&1 \
	  || { tail -n 20 $(1)/sta.log; exit 1; }
	@for section in $(TIMING_SECTIONS); do \
	  awk -v title="$$section" '/^==== /{inside = index($$0, title) > 0; next} inside && NF' \
	    $(1)/timing.rpt | grep -q -v 'No paths found' \
	    || { echo "$(1)/timing.rpt: section '$$section' is missing or empty"; exit 1; }; \
	done
	@echo "== $(1)"
	@grep -E '^(cells|wns|tns|worst slack)' $(1)/timing.rpt
	@echo "Decision to permit loop: $$(sed -n '/==== Decision to permit/,$$p' $(1)/timing.rpt \
	  | grep -m1 'slack')"
	@echo "Decision into the energy credit: $$(sed -n '/==== Decision into the energy/,$$p' \
	  $(1)/timing.rpt | grep -m1 'slack')"
endef

synth: $(SYNTH_LIBS)
	@mkdir -p $(SYNTH_DIR)/full $(SYNTH_DIR)/reduced $(SYNTH_DIR)/units
	$(call synth_run,$(SYNTH_DIR)/full,,0)
	$(call sta_run,$(SYNTH_DIR)/full)
	$(call synth_run,$(SYNTH_DIR)/reduced,$(TQ_REDUCED_DEFINES),0)
	$(call sta_run,$(SYNTH_DIR)/reduced)
	$(call synth_run,$(SYNTH_DIR)/units,,1)
	$(PYTHON) scripts/unit_cells.py $(SYNTH_DIR)/units/stat.txt

# make synth_units runs the hierarchical synthesis of make synth alone, for the cells per unit.
.PHONY: synth_units
synth_units: $(SYNTH_LIBS)
	@mkdir -p $(SYNTH_DIR)/units
	$(call synth_run,$(SYNTH_DIR)/units,,1)
	$(PYTHON) scripts/unit_cells.py $(SYNTH_DIR)/units/stat.txt

# LAYOUT
# The reduced build is still too large for a layout to finish here in a few hours, so make pnr lays
# it out partition by partition. The decision-to-permit units share one partition, so their loop is
# timed whole, and every other unit is a partition of its own. make -j2 pnr runs two flows at a
# time, and this order starts tq_decide only when tq_csr or tq_stats has finished. Make does not
# keep the routers apart. Where the router of tq_decide (about 16 GB) meets that of tq_csr (12 GB)
# or tq_stats (9 GB), the two need 25 to 28 GB, so on a machine with less memory run make pnr
# with one job.
PNR_PARTS       := csr stats decide loop telem energy thermal pool
PNR_TOP_decide  := tq_decide
PNR_TOP_csr     := tq_csr
PNR_TOP_stats   := tq_stats
PNR_TOP_loop    := tq_cap_loop
PNR_TOP_telem   := tq_telem
PNR_TOP_energy  := tq_energy_est
PNR_TOP_thermal := tq_thermal
PNR_TOP_pool    := tq_pool
PNR_TARGETS     := $(addprefix pnr_,$(PNR_PARTS))

# The thermal unit is small and has the configuration bus on its ports, so at the usual
# utilization its die is too small for its pins. The tenant map and limits widened the bus to
# 1,688 pins, more than the 1,668 places of the die at 20 %.
PNR_UTIL_thermal := 15

# $(call pnr_sources,top,list) writes the files slang parsed for a top, in order, so the flow gets
# the same sources as the .f lists. A partition's interface ports become ports of its own.
pnr_sources = $(SLANG) -q --allow-toplevel-iface-ports --top $(1) -f $(RTL_F) --Mall $(2)

# $(call pnr_flow,part) runs the stock flow on one partition in a work folder of its own. The stock
# flow is run with one job, because some of its results are made as side files of another step and
# have no rule of their own, so a parallel make looks for them too early.
pnr_flow = $(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR)/$(1) PNR_TOP=$(PNR_TOP_$(1)) \
	  $(if $(PNR_UTIL_$(1)),CORE_UTILIZATION=$(PNR_UTIL_$(1))) \
	  PNR_FILE_LIST=$(CURDIR)/$(PNR_DIR)/$(1)/verilog_files.txt

.PHONY: $(PNR_TARGETS)

# /usr/bin/time keeps the run time and the peak memory of the largest flow process for the report.
# The flow times both corners together, so syn/pnr_sta.tcl times each one on the final design,
# and the report fails the target on any missed criterion of any partition.
pnr: $(PNR_TARGETS)
	$(PYTHON) scripts/pnr_report.py $(foreach part,$(PNR_PARTS),$(PNR_TOP_$(part))=$(PNR_DIR)/$(part))

# PNR_STOP names a stage of the stock flow (synth, floorplan, place, ...) to stop after, with no
# timing of the corners, for example make pnr_stats PNR_STOP=floorplan.
PNR_STOP ?=

$(PNR_TARGETS): pnr_%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -n "$(PNR_TOP_$*)" || { echo "no partition named $*"; exit 1; }
	mkdir -p $(PNR_DIR)/$*
	$(call pnr_sources,$(PNR_TOP_$*),$(PNR_DIR)/$*/verilog_files.txt)
	/usr/bin/time -v -o $(PNR_DIR)/$*/time.txt $(call pnr_flow,$*) $(PNR_STOP)
	@if [ -n "$(PNR_STOP)" ]; then echo "$@ stopped after $(PNR_STOP)"; exit 0; fi; \
	$(call pnr_flow,$*) RUN_SCRIPT=$(CURDIR)/syn/pnr_sta.tcl RUN_LOG_NAME_STEM=7_pnr_sta run \
	  > /dev/null || { tail -n 20 $(PNR_DIR)/$*/logs/asap7/$(PNR_TOP_$*)/base/7_pnr_sta.log; exit 1; }

# MUTANTS
mutants:
	$(PYTHON) scripts/mutants_run.py -j $(MUTANT_JOBS)

# The targets of the rows that make ci runs are run in the tree first and are the baselines of their
# mutants, so they run without the known-issue list. Their models are then built, and the mutant
# copies compile through the ccache of this build, which spares the files a mutant leaves unchanged.
# A mutant that changes a header of the model, as about a quarter of the rows do, recompiles all of it.
MUTANT_CI_TARGETS := $(sort $(shell awk -F '\t' 'NR == FNR { if ($$1 !~ /^\#/ && NF) units[$$1]; next } \
                       ($$2 in units) { print $$8 }' dv/mutants/ci_units.txt dv/mutants/table.tsv))

$(MUTANT_CI_TARGETS): export KNOWN_ISSUES := /dev/null

mutants-ci: $(MUTANT_CI_TARGETS)
	@$(PYTHON) scripts/mutants_run.py -j $(MUTANT_JOBS) --units-file dv/mutants/ci_units.txt --targets-passed

