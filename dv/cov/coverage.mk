COV_DIR        := $(BUILD)/cov
COV_DATA       := $(TOP_DIR)/cov
COV_MERGED     := $(COV_DIR)/merged.dat
COV_TARGET     ?= 90
COV_EXCLUSIONS := dv/cov/exclusions.txt
COV_GROUPS     := dv/cov/cover_points.txt
VL_COVERAGE    ?= verilator_coverage

# TENANT COVER PROBE
# The tenant permits, demands and ramped limits never reach the ports, so a probe bound into
# tq_decide samples them for tq_tenant_cov. It needs the RTL hierarchy, so the netlist build of
# dv/gate leaves it out.
COV_PROBE_SRCS := dv/cov/tq_tenant_cov_probe.sv dv/cov/tq_tenant_cov_bind.sv
TOP_TB_SRCS    += $(COV_PROBE_SRCS)

$(TOP_SIM) $(RED_SIM): $(COV_PROBE_SRCS)

# RUNS IN THE COVERAGE SET
# The top-level simulation is built with line coverage, so every run of every top-level test
# writes its own data file, <test>_<seed>.dat in $(COV_DATA), and the coverage figures come from
# the runs that make test does anyway. A run that fails stops before it writes its data file, and
# the runs listed in dv/known_issues.txt are left out and counted.
COV_TESTS    := $(filter test_top_%,$(filter-out test_top_delayed,$(TOP_TESTS)))
COV_NAMES    := $(COV_TESTS:test_top_%=%)
COV_RUNS     := $(foreach t,$(COV_NAMES),$(addprefix $(t)_,$(call top_seeds,$(t))))
COV_UNSEEDED := $(foreach t,$(COV_NAMES),$(if $(call top_seeds,$(t)),,$(t)))

# Each test's data files are removed before its runs start, so a data file is merged only when
# a run of this make wrote it.
COV_CLEAR    := $(addprefix cov_clear_,$(COV_NAMES))

.PHONY: coverage $(COV_CLEAR)

$(COV_CLEAR): cov_clear_%:
	@rm -f $(foreach s,$(call top_seeds,$*),$(COV_DATA)/$*_$(s).dat)

$(COV_TESTS): test_top_%: | cov_clear_%

# MERGE AND CHECK
coverage: $(COV_TESTS)
	@rm -rf $(COV_MERGED) $(COV_DIR)/annotate; mkdir -p $(COV_DIR)
	@status=0; known=$${KNOWN_ISSUES:-dv/known_issues.txt}; files=""; merged=0; left=0; missing=""; \
	for t in $(COV_UNSEEDED); do missing="$$missing $$t(no seed list)"; done; \
	for run in $(COV_RUNS); do \
	  if [ -f "$$known" ] && cut -f1 "$$known" | grep -qxF "top_$$run"; then left=$$((left + 1)); \
	  elif [ -f $(COV_DATA)/$$run.dat ]; then \
	    files="$$files $(COV_DATA)/$$run.dat"; merged=$$((merged + 1)); \
	  else \
	    missing="$$missing $$run"; \
	  fi; \
	done; \
	if [ -z "$$missing" ] && [ $$merged -gt 0 ]; then \
	  echo "PASS: coverage_runs ($$merged top-level runs merged, $$left known failures left out)"; \
	elif [ -z "$$missing" ]; then \
	  echo "FAIL: coverage_runs (no run to merge, $$left known failures left out)"; status=1; \
	else \
	  echo "FAIL: coverage_runs ($$merged top-level runs merged, no data file from:$$missing)"; \
	  status=1; \
	fi; \
	if [ $$merged -gt 0 ] && $(VL_COVERAGE) --write $(COV_MERGED) $$files; then \
	  $(VL_COVERAGE) --annotate $(COV_DIR)/annotate --annotate-min 1 $(COV_MERGED) > /dev/null; \
	  python3 dv/cov/cov_check.py $(COV_MERGED) --exclusions $(COV_EXCLUSIONS) \
	    --groups $(COV_GROUPS) --target $(COV_TARGET) --report $(COV_DIR)/report.txt || status=1; \
	else \
	  echo "FAIL: coverage_merge ($(VL_COVERAGE) could not merge the data files of $(COV_DATA))"; \
	  status=1; \
	fi; \
	exit $$status
