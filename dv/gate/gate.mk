NETLIST_DIR     := $(BUILD)/netlist
NETLIST_WORK    := $(PNR_DIR)/top
NETLIST         ?= $(NETLIST_WORK)/results/asap7/$(TOP)/base/1_2_yosys.v
NETLIST_DEFINES := $(addprefix -D,$(TQ_REDUCED_DEFINES))
IVERILOG        ?= iverilog
VVP             ?= vvp

ASAP7_CELL_DIR   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_CELLS    = $(wildcard $(ASAP7_CELL_DIR)/*RVT*.v) $(ASAP7_CELL_DIR)/empty.v

# Top-level runs on the netlist, as test:seed. path_random throttles nothing, throttle_caps keeps
# the static budget and the bandwidth cap binding, cycle exact, throttle_credit adds the energy
# credit of the power cap, and tenant_window holds one tenant far over its tenant budget while the
# others stay under theirs. rh_bound hammers a bank in each subchannel with steering in force, so
# steering refuses hot activates, and checks the bound on hot passes and the hot mask in every
# cycle. NETLIST_THROTTLE_ARGS goes to the throttle_credit run only, for example
# +power_cap=<budget in mW>.
NETLIST_RUNS          := path_random:1 throttle_caps:1 throttle_credit:1 tenant_window:1 rh_bound:3
NETLIST_THROTTLE_ARGS ?=

.PHONY: gate_netlist gate_x gate_top gate_top_rtl netlist_present

# NETLIST OF THE WHOLE BLOCK
# make pnr lays out partitions only, so the stock flow runs just its synthesis step on the whole
# block, with the layout's configuration and reduced sizes. The synthesis takes about 20 minutes,
# so gate_x and gate_top only check that the netlist is there and never rebuild it.
PNR_TOP_top     := $(TOP)

gate_netlist:
	@test -n "$(FLOW_HOME)" || { echo "FAIL: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(NETLIST_WORK)
	$(call pnr_sources,$(TOP),$(NETLIST_WORK)/verilog_files.txt)
	$(call pnr_flow,top) synth
	@test -f $(NETLIST) || { echo "FAIL: the flow left no $(NETLIST)"; exit 1; }

netlist_present:
	@test -n "$(FLOW_HOME)" || { echo "FAIL: FLOW_HOME is not set"; exit 1; }
	@test -f $(NETLIST) || { echo "FAIL: $(NETLIST) is missing (make gate_netlist first)"; exit 1; }

# RESET FROM UNKNOWN STATE
# Icarus keeps X, so every flop starts unknown and only the reset can clear it.
gate_x: netlist_present
	@mkdir -p $(NETLIST_DIR)
	$(IVERILOG) -g2012 $(NETLIST_DEFINES) -s tb_gate_x -o $(NETLIST_DIR)/gate_x.vvp \
	  rtl/pkg/tq_pkg.sv $(NETLIST) $(NETLIST_CELLS) $(MACRO_MODELS) dv/gate/tb_gate_x.sv
	@$(call run_test,gate_x,$(VVP) -n $(NETLIST_DIR)/gate_x.vvp)

# TOP-LEVEL TEST ON THE NETLIST
# The netlist is synthesized at reduced sizes, so the testbench is built with the same defines. The
# bound checkers and the cover probe need the RTL hierarchy and are left out.
NETLIST_TB_SRCS = $(filter-out $(COV_PROBE_SRCS),$(TOP_TB_SRCS))

$(NETLIST_DIR)/flat.v: $(NETLIST) $(SYNTH_LIBS) $(MACRO_MODELS) dv/gate/netlist_flat.tcl | netlist_present
	@mkdir -p $(@D)
	env TOP=$(TOP) LIBS="$(SYNTH_LIBS)" MODELS="$(MACRO_MODELS)" NETLIST=$(NETLIST) OUT=$@ TMPDIR=/tmp \
	  $(YOSYS) -q -l $(NETLIST_DIR)/flat.log -c dv/gate/netlist_flat.tcl

$(NETLIST_DIR)/top/sim: $(NETLIST_DIR)/flat.v $(NETLIST_TB_SRCS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_SIM_FLAGS) $(NETLIST_DEFINES) --top-module tb_top -Mdir $(@D) -o sim \
	  rtl/pkg/tq_pkg.sv $(NETLIST_DIR)/flat.v +incdir+dv/env/cmd +incdir+dv/env/apb +incdir+dv/env/pwr \
	  $(NETLIST_TB_SRCS) > $(@D)/build.log 2>&1 || { tail -n 20 $(@D)/build.log; exit 1; }

# $(call gate_runs,prefix,simulator) runs every test of NETLIST_RUNS, logs named <prefix>_<test>_<seed>
gate_runs = fail=0; for run in $(NETLIST_RUNS); do \
	  test=$${run%:*}; seed=$${run\#*:}; extra=; \
	  if [ $$test = throttle_credit ]; then extra="$(NETLIST_THROTTLE_ARGS)"; fi; \
	  scripts/run_test.sh $(TEST_LOGS) $(1)_$${test}_$$seed $(2) +test=$$test +seed=$$seed \
	    +verilator+seed+$$seed $(TOP_RUN_ARGS) $$extra || fail=1; \
	  grep -h -E "^SUMMARY $$test seed=|^MEASURED $$test seed=$$seed (throttle_leave_outs|candidates_judged|credit_leave_outs|hot_passes)" \
	    $(TEST_LOGS)/$(1)_$${test}_$$seed.log | sed 's/^/  /'; \
	done; exit $$fail

gate_top: netlist_present $(NETLIST_DIR)/top/sim $(TOP_DIR)/cases.txt
	@$(call gate_runs,gate_top,$(NETLIST_DIR)/top/sim)

# The same runs on the RTL at the reduced sizes, bound checkers included
gate_top_rtl: $(RED_SIM) $(TOP_DIR)/cases.txt
	@$(call gate_runs,gate_rtl,$(RED_SIM))
