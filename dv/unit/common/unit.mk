# Shared bench files, compiled ahead of each bench's own. Benches include tq_tb_idle.svh.
UNIT_TB_COMMON := +incdir+dv/unit/common dv/unit/common/tq_tb_pkg.sv dv/unit/common/tq_tb_clock.sv

# $(call unit_seeds,test,seeds,command) runs the command once a seed, with $$seed set, and logs each
# run as <test>_seed<seed>. It leaves status at 1 when a run failed. A mutant run stops at its first
# failure, since one is all a kill needs.
unit_seeds = status=0; \
  for seed in $(2); do \
    scripts/run_test.sh $(TEST_LOGS) $(1)_seed$$seed $(3) || \
      { status=1; test -z "$$MUTANT_RUN" || break; }; \
  done

.PHONY: lint_common

lint_common:
	$(VERILATOR) --lint-only -Wall --top-module tq_tb_clock $(UNIT_TB_COMMON)
	$(SLANG) -Wextra -Werror --top tq_tb_clock $(UNIT_TB_COMMON)
