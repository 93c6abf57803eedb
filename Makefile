# Turquino-DPC build flow
SHELL      := /bin/bash
BUILD      ?= build
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
VL_JOBS    ?= 2

RTL_F      := rtl/tq_top.f
CHK_F      := rtl/tq_chk.f
TOP        := tq_top

# Verilator compiles through ccache where it is installed, so the mutant copies and the coverage
# build reuse the objects of the modules they share with the plain build.
CCACHE     := $(shell command -v ccache 2> /dev/null)
ifneq ($(CCACHE),)
export OBJCACHE         := $(CCACHE)
export CCACHE_DIR       ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR   := /
export CCACHE_NOHASHDIR := 1
endif

# Common Verilator options for testbenches; -march=native is never used
VL_SIM_FLAGS := --binary --timing --assert --coverage-user -Wno-fatal -O2 -j $(VL_JOBS) \
                --x-assign unique --x-initial unique -CFLAGS -O1

UNIT_TESTS :=
TOP_TESTS  :=

# $(call run_test,name,command) runs a test and reports PASS, FAIL or KNOWN-FAIL (dv/known_issues.txt)
TEST_LOGS  := $(BUILD)/logs
run_test    = scripts/run_test.sh $(TEST_LOGS) $(strip $(1)) $(2)

.PHONY: all ci lint elab test model synth pnr mutants mutants-ci clean
all: lint elab test

-include dv/unit/*/unit.mk
-include dv/tb/top.mk
-include dv/tb/ref.mk
-include dv/tb/pwr.mk
-include dv/tb/stats.mk
-include dv/tb/therm.mk
-include dv/tb/credit.mk
-include dv/tb/pool.mk
-include dv/tb/reduced.mk
-include dv/ring/ring.mk
-include syn/flow.mk
-include dv/model/model.mk
-include dv/tb_reg/reg.mk
-include dv/formal/formal.mk
-include dv/cov/coverage.mk
-include dv/gate/gate.mk

test: $(UNIT_TESTS) $(TOP_TESTS)
	@test -n "$(strip $^)" || { echo "FAIL: test (no unit or top-level test is defined)"; exit 1; }

ci: lint elab test formal coverage mutants-ci

clean:
	rm -rf $(BUILD)
