NETLIST_DIR     := $(BUILD)/netlist
NETLIST_WORK    := $(PNR_DIR)/top
NETLIST         ?= $(NETLIST_WORK)/results/asap7/$(TOP)/base/1_2_yosys.v
NETLIST_DEFINES := $(addprefix -D,$(TQ_REDUCED_DEFINES))
IVERILOG        ?= iverilog
VVP             ?= vvp

ASAP7_CELL_DIR   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_CELLS    = $(wildcard $(ASAP7_CELL_DIR)/*RVT*.v) $(ASAP7_CELL_DIR)/empty.v

# The seed of the top-level test run on the netlist
NETLIST_TEST    := path_random
NETLIST_SEED    := 1

.PHONY: gate_netlist gate_x gate_top netlist_present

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
	  rtl/pkg/tq_pkg.sv $(NETLIST) $(NETLIST_CELLS) dv/gate/tb_gate_x.sv
	@$(call run_test,gate_x,$(VVP) -n $(NETLIST_DIR)/gate_x.vvp)

# TOP-LEVEL TEST ON THE NETLIST
# The netlist is synthesized at reduced sizes, so the testbench is built with the same defines. The
# bound checkers need the RTL hierarchy and are left out.
$(NETLIST_DIR)/flat.v: $(NETLIST) $(SYNTH_LIBS) dv/gate/netlist_flat.tcl | netlist_present
	@mkdir -p $(@D)
	env TOP=$(TOP) LIBS="$(SYNTH_LIBS)" NETLIST=$(NETLIST) OUT=$@ TMPDIR=/tmp \
	  $(YOSYS) -q -l $(NETLIST_DIR)/flat.log -c dv/gate/netlist_flat.tcl

$(NETLIST_DIR)/top/sim: $(NETLIST_DIR)/flat.v $(TOP_TB_SRCS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_SIM_FLAGS) $(NETLIST_DEFINES) --top-module tb_top -Mdir $(@D) -o sim \
	  rtl/pkg/tq_pkg.sv $(NETLIST_DIR)/flat.v +incdir+dv/env/cmd +incdir+dv/env/apb +incdir+dv/env/pwr \
	  $(TOP_TB_SRCS) > $(@D)/build.log 2>&1 || { tail -n 20 $(@D)/build.log; exit 1; }

gate_top: netlist_present $(NETLIST_DIR)/top/sim $(TOP_DIR)/cases.txt
	@$(call run_test,gate_top_$(NETLIST_TEST)_$(NETLIST_SEED),$(NETLIST_DIR)/top/sim \
	  +test=$(NETLIST_TEST) +seed=$(NETLIST_SEED) +verilator+seed+$(NETLIST_SEED) $(TOP_RUN_ARGS))
