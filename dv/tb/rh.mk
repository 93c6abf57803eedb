# SEEDS OF THE ROW-HAMMER STEERING TESTS
# rh_figure prints the measured RAA figures and runs one seed. rh_h5_bound places its activates
# from the refill timer, so one seed builds the case in every round.
TOP_SEEDS_rh_bound        := 1 2 3
TOP_SEEDS_rh_settings     := 1 2
TOP_SEEDS_rh_combined     := 1 2
TOP_SEEDS_rh_reset        := 1 2
TOP_SEEDS_rh_transparency := 1 2 3
TOP_SEEDS_rh_h1_split     := 1 2
TOP_SEEDS_rh_h2_floor     := 1 2
TOP_SEEDS_rh_h3_release   := 1 2
TOP_SEEDS_rh_h4_defer     := 1 2
TOP_SEEDS_rh_h5_bound     := 1
TOP_SEEDS_rh_figure       := 1
TOP_SEEDS_rh_stats        := 1 2

RH_NAMES   := rh_bound rh_settings rh_combined rh_reset rh_transparency rh_h1_split rh_h2_floor \
              rh_h3_release rh_h4_defer rh_h5_bound rh_figure rh_stats
RH_TARGETS := $(addprefix test_top_,$(RH_NAMES))
TOP_TESTS  += $(RH_TARGETS)

# tb_top.sv names this package, so it stays last. The prerequisites of TOP_SIM were expanded in
# top.mk, so the new source is added to them here.
TOP_TB_SRCS := $(filter-out dv/tb/tb_top.sv,$(TOP_TB_SRCS)) dv/tb/tq_rh_tests.sv dv/tb/tb_top.sv
TOP_DEPS    += dv/tb/tq_rh_tests.sv
$(TOP_SIM): dv/tb/tq_rh_tests.sv

.PHONY: $(RH_TARGETS) test_top_rh

test_top_rh: $(RH_TARGETS)

$(RH_TARGETS): test_top_%: $(TOP_SIM) $(TOP_DIR)/cases.txt
	@mkdir -p $(TOP_LOGS) $(TOP_DIR)/cov
	@$(call top_runs,$*,$(TOP_SEEDS_$*))
