STATS_BUILD := $(BUILD)/unit_stats
STATS_RTL   := rtl/pkg/tq_pkg.sv rtl/csr/tq_csr_pkg.sv rtl/if/*.sv rtl/lib/tq_regfile_64x64_model.sv \
               rtl/lib/tq_ram_2p.sv \
               $(shell cat rtl/stats/stats.f)
STATS_CHK   := rtl/chk/tq_stats_chk.sv rtl/chk/tq_stats_bind.sv
STATS_TB     = $(UNIT_TB_COMMON) dv/unit/stats/tb_stats.sv
STATS_SEEDS := 1 2 3

UNIT_TESTS += test_stats
.PHONY: test_stats lint_stats

test_stats:
	mkdir -p $(STATS_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_stats -Mdir $(STATS_BUILD) -o sim \
	  $(STATS_RTL) $(STATS_CHK) $(STATS_TB)
	@$(call unit_seeds,test_stats,$(STATS_SEEDS),$(STATS_BUILD)/sim +seed=$$seed \
	  +verilator+coverage+file+$(STATS_BUILD)/coverage_$$seed.dat); \
	exit $$status

lint_stats: lint_common
	$(VERILATOR) --lint-only -Wall --top-module tq_stats dv/unit/stats/lint.vlt $(STATS_RTL) \
	  $(STATS_CHK)
	$(SLANG) -Wextra -Werror --allow-toplevel-iface-ports --top tq_stats $(STATS_RTL) $(STATS_CHK)
