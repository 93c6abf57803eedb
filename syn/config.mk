# make pnr names the partition's top module
PNR_TOP               ?= tq_top
export DESIGN_NAME     = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)
export PLATFORM        = asap7

# SOURCES
# make pnr writes the file list that slang parsed from the .f lists.
TQ_ROOT               := $(abspath $(dir $(DESIGN_CONFIG))/..)
export VERILOG_FILES   = $(addprefix $(TQ_ROOT)/,$(shell cat $(PNR_FILE_LIST)))
export SDC_FILE        = $(TQ_ROOT)/syn/tq.sdc

# REDUCED SIZES
# The full-size block is past 40,000 cells, so the layout runs two ranks per subchannel and two
# bank groups per rank. make synth times the full-size block beside this build.
include $(dir $(DESIGN_CONFIG))reduced.mk
export VERILOG_DEFINES = $(addprefix -D ,$(TQ_REDUCED_DEFINES))

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_SLANG_ARGS   = --allow-toplevel-iface-ports
export ADDER_MAP_FILE    :=

# MACROS
# The event log of tq_stats is the platform's 64 x 64 register file (rtl/lib/tq_ram_2p.sv), so the
# stats partition and the whole block read its abstract and its liberty view in place. The flow
# keeps every cell of ADDITIONAL_LIBS a black box, so the model of the macro among the sources is
# left out of synthesis. The other partitions have no macro.
ifneq ($(filter $(PNR_TOP),tq_stats tq_top),)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
endif

# CORNERS
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*
