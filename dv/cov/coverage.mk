COV_DIR        := $(BUILD)/cov
COV_DATA       := $(TOP_DIR)/cov
COV_MERGED     := $(COV_DIR)/merged.dat
COV_TARGET     ?= 90
COV_EXCLUSIONS := dv/cov/exclusions.txt
COV_GROUPS     := dv/cov/cover_points.txt
VL_COVERAGE    ?= verilator_coverage

# RUNS IN THE COVERAGE SET
# The top-level simulation is built with line coverage, so every run of every top-level test
# writes its own data file into $(COV_DATA) and the coverage figures come from the runs that
# make test does anyway. A run that fails writes no data file, and a known failure leaves its
# run out.
COV_TESTS := $(filter test_top_%,$(filter-out test_top_delayed,$(TOP_TESTS)))

.PHONY: coverage

coverage: $(COV_TESTS)
	@rm -rf $(COV_MERGED) $(COV_DIR)/annotate; mkdir -p $(COV_DIR)
	@status=0; runs=$$(ls $(COV_DATA)/*.dat 2> /dev/null | wc -l); \
	if [ $$runs -gt 0 ]; then echo "PASS: coverage_runs ($$runs top-level runs gave data)"; \
	else echo "FAIL: coverage_runs (no data file in $(COV_DATA))"; status=1; fi; \
	if [ $$runs -gt 0 ] && $(VL_COVERAGE) --write $(COV_MERGED) $(COV_DATA)/*.dat; then \
	  $(VL_COVERAGE) --annotate $(COV_DIR)/annotate --annotate-min 1 $(COV_MERGED) > /dev/null; \
	  python3 dv/cov/cov_check.py $(COV_MERGED) --exclusions $(COV_EXCLUSIONS) \
	    --groups $(COV_GROUPS) --target $(COV_TARGET) --report $(COV_DIR)/report.txt || status=1; \
	else \
	  echo "FAIL: coverage_merge ($(VL_COVERAGE) could not merge $(COV_DATA))"; status=1; \
	fi; \
	exit $$status
