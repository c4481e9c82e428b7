# Walk, label and statistics units together against the reference model. The unit
# lists can be overridden to run the testbench on other copies of the units.
CCL_UF_RTL ?= $(sort $(wildcard rtl/csw_ccl_walk*.v rtl/csw_ccl_labels*.v rtl/csw_ccl_stats*.v))
CCL_UF_CHECKERS ?= $(wildcard \
  dv/ccl/checkers/csw_ccl_walk_checker.sv dv/ccl/checkers/csw_ccl_walk_bind.sv \
  dv/ccl/checkers/csw_ccl_labels_checker.sv dv/ccl/checkers/csw_ccl_labels_bind.sv \
  dv/ccl/checkers/csw_ccl_stats_checker.sv dv/ccl/checkers/csw_ccl_stats_bind.sv) \
  dv/checkers/csw_fifo_checker.sv dv/checkers/csw_fifo_bind.sv \
  dv/checkers/csw_skid_checker.sv dv/checkers/csw_skid_bind.sv
CCL_UF_MODEL ?= dv/ccl/model/csw_ccl_model_pkg.sv dv/ccl/model/csw_ccl_masks_pkg.sv
CCL_UF_FILES = +incdir+rtl/include +incdir+dv/units/ccl_uf \
  rtl/common/csw_fifo.v rtl/common/csw_skid.v rtl/common/csw_ram_1r1w.v rtl/common/csw_ram_1rw.v \
  dv/macros/fakeregfile_128x64.v dv/macros/fakeram7_2048x39.v \
  $(CCL_UF_RTL) $(CCL_UF_CHECKERS) $(CCL_UF_MODEL) \
  dv/units/ccl_uf/csw_ccl_uf_jobs_pkg.sv dv/units/ccl_uf/csw_ccl_uf_tb.sv

# Pool and width of each test
CCL_UF_SIZE_unit := -GMAX_WIDTH=64 -GLABELS=128
CCL_UF_SIZE_tiny := -GMAX_WIDTH=16 -GLABELS=8
CCL_UF_SIZE_pool8 := -GMAX_WIDTH=32 -GLABELS=8
CCL_UF_SIZE_pool16 := -GMAX_WIDTH=64 -GLABELS=16
CCL_UF_SIZE_full := -GMAX_WIDTH=4096 -GLABELS=1024
CCL_UF_SIZE_pool4 := -GMAX_WIDTH=32 -GLABELS=4
CCL_UF_SIZE_pool5 := -GMAX_WIDTH=32 -GLABELS=5
CCL_UF_SIZE_pool8-wide := -GMAX_WIDTH=64 -GLABELS=8
CCL_UF_SIZE_pool12 := -GMAX_WIDTH=64 -GLABELS=12
CCL_UF_SIZE_pool16-wide := -GMAX_WIDTH=128 -GLABELS=16

# Test, size, seed and job count
CCL_UF_smoke := -GTEST=0 $(CCL_UF_SIZE_unit) 101
CCL_UF_all4x4-c4 := -GTEST=1 $(CCL_UF_SIZE_tiny) 102
CCL_UF_all4x4-c8 := -GTEST=10 $(CCL_UF_SIZE_tiny) 103
CCL_UF_random := -GTEST=2 $(CCL_UF_SIZE_unit) 104 -GJOBS=2000
CCL_UF_random-full := -GTEST=2 $(CCL_UF_SIZE_full) 105 -GJOBS=400
CCL_UF_directed := -GTEST=3 $(CCL_UF_SIZE_full) 106
CCL_UF_c1 := -GTEST=4 $(CCL_UF_SIZE_unit) 107 -GJOBS=300
CCL_UF_c2-pool8 := -GTEST=5 $(CCL_UF_SIZE_pool8) 108
CCL_UF_c2-full := -GTEST=5 $(CCL_UF_SIZE_full) 109
CCL_UF_read-error := -GTEST=6 $(CCL_UF_SIZE_unit) 110 -GJOBS=800
CCL_UF_random-pool16 := -GTEST=2 $(CCL_UF_SIZE_pool16) 114 -GJOBS=1500
CCL_UF_reset := -GTEST=11 $(CCL_UF_SIZE_unit) 115 -GJOBS=100 -GMIN_RESET=2
CCL_UF_reset-pulse := -GTEST=11 $(CCL_UF_SIZE_unit) 117 -GJOBS=20 -GMIN_RESET=1
CCL_UF_stall := -GTEST=12 $(CCL_UF_SIZE_unit) 116 -GJOBS=1000
CCL_UF_row-bound-c4 := -GTEST=7 $(CCL_UF_SIZE_full) 111
CCL_UF_row-bound-c8 := -GTEST=8 $(CCL_UF_SIZE_full) 112
CCL_UF_row-bound-comb := -GTEST=9 $(CCL_UF_SIZE_full) 113
CCL_UF_row-bound-random := -GTEST=13 $(CCL_UF_SIZE_full) 118 -GJOBS=300
CCL_UF_deep := -GTEST=14 $(CCL_UF_SIZE_full) 119 -GJOBS=40
CCL_UF_long-stall := -GTEST=15 $(CCL_UF_SIZE_full) 120 -GJOBS=20
CCL_UF_cut-every := -GTEST=16 $(CCL_UF_SIZE_tiny) 121
CCL_UF_overflow-pool4 := -GTEST=17 $(CCL_UF_SIZE_pool4) 122 -GJOBS=100
CCL_UF_overflow-pool5 := -GTEST=17 $(CCL_UF_SIZE_pool5) 126 -GJOBS=100
CCL_UF_overflow-pool8 := -GTEST=17 $(CCL_UF_SIZE_pool8-wide) 123 -GJOBS=100
CCL_UF_overflow-pool12 := -GTEST=17 $(CCL_UF_SIZE_pool12) 127 -GJOBS=100
CCL_UF_overflow-pool16 := -GTEST=17 $(CCL_UF_SIZE_pool16-wide) 124 -GJOBS=100
CCL_UF_back-to-back := -GTEST=18 $(CCL_UF_SIZE_unit) 125 -GJOBS=400
CCL_UF_label-wait-pool8 := -GTEST=19 $(CCL_UF_SIZE_pool8) 128
CCL_UF_label-wait-pool16 := -GTEST=19 $(CCL_UF_SIZE_pool16) 129
CCL_UF_label-wait-full := -GTEST=19 $(CCL_UF_SIZE_full) 130
CCL_UF_stack-refill := -GTEST=20 $(CCL_UF_SIZE_unit) 131
CCL_UF_hold-full := -GTEST=21 $(CCL_UF_SIZE_unit) 132

CCL_UF_TESTS := $(addprefix ccl-uf-,smoke all4x4-c4 all4x4-c8 random random-full random-pool16 \
  directed c1 c2-pool8 c2-full read-error reset reset-pulse stall row-bound-c4 row-bound-c8 \
  row-bound-comb row-bound-random deep long-stall cut-every overflow-pool4 overflow-pool5 \
  overflow-pool8 overflow-pool12 overflow-pool16 back-to-back label-wait-pool8 label-wait-pool16 \
  label-wait-full stack-refill hold-full)
TESTS += $(CCL_UF_TESTS)

# CCL_SEED, when set, replaces every test's own seed (see regress-ccl).
ccl_uf_seed = $(or $(CCL_SEED),$(filter-out -G%,$(CCL_UF_$(1))))
# Every state bit of the three units starts at a random value.
ccl_uf_random_init = $(foreach unit,csw_ccl_walk csw_ccl_labels csw_ccl_stats,\
  $(call sim_random_init,$(1),$(unit)))

# A failing job leaves its mask and both record lists in $(BUILD)/cases.
$(addprefix test-,$(CCL_UF_TESTS)): test-ccl-uf-%:
	@mkdir -p $(BUILD)/cases
	@dv/scripts/run_sim.sh ccl-uf-$* $(LOG_DIR) $(call ccl_uf_seed,$*) tb $(CCL_UF_FILES) \
	  $(filter -G%,$(CCL_UF_$*)) $(call ccl_uf_random_init,$(call ccl_uf_seed,$*)) \
	  +uf_cases=$(BUILD)/cases +uf_name=ccl-uf-$*
