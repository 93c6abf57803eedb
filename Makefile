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

# Verilator compiles through ccache where it is installed, so the mutant copies reuse the objects
# of every file their mutant leaves unchanged. Paths are hashed relative to the tree, so a copy
# under build/mutants hits the objects of the repository's own build, while the tools outside the
# tree keep their absolute paths.
CCACHE     := $(shell command -v ccache 2> /dev/null)
ifneq ($(CCACHE),)
export OBJCACHE         := $(CCACHE)
export CCACHE_DIR       ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR   := $(CURDIR)
export CCACHE_NOHASHDIR := 1
endif

# Common Verilator options for testbenches; -march=native is never used. Verilator groups its
# output files by the number of build jobs unless told otherwise, so VL_GROUPS fixes the grouping
# and the generated files are the same at any VL_JOBS. A unit model is not grouped, so a mutant
# changes only the files it touches. A model of the whole block compiles each file against a
# header of every module, which makes it about three times as slow ungrouped, so top.mk and
# reg.mk group it in two.
VL_GROUPS    ?= 0
VL_SIM_FLAGS  = --binary --timing --assert --coverage-user -Wno-fatal -O2 -j $(VL_JOBS) \
                --output-groups $(VL_GROUPS) --x-assign unique --x-initial unique -CFLAGS -O1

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
-include dv/tb/tenant.mk
-include dv/tb/tenant_directed.mk
-include dv/tb/rh.mk
-include dv/tb/loop_entry.mk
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

# ORDER OF make ci
# mutants-ci runs the targets of its rows in the tree first (syn/flow.mk). The power-cap runs are
# the longest, so they start first.
CI_LONG_RUNS := $(addprefix test_top_,$(PWR_CAP_NAMES) pwr_cap_lull pwr_cap_rank pwr_corner_stuck \
                  tenant_pwr_step tenant_pwr_windup pool_borrow pool_recall)

ci: lint elab $(CI_LONG_RUNS) mutants-ci test formal coverage

clean:
	rm -rf $(BUILD)
