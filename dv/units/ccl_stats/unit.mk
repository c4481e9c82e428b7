CCL_STATS_FILES := +incdir+rtl/include rtl/common/csw_fifo.v rtl/common/csw_ram_1r1w.v \
  rtl/csw_ccl_stats_terms.v rtl/csw_ccl_stats.v $(MACRO_MODELS) \
  dv/ccl/checkers/csw_ccl_stats_checker.sv dv/ccl/checkers/csw_ccl_stats_bind.sv \
  dv/checkers/csw_fifo_checker.sv dv/checkers/csw_fifo_bind.sv dv/units/ccl_stats/tb_ccl_stats.sv
CCL_STATS_MODE_random := -GMODE=0 -GLABELS=8 -GCOMMANDS=20000
CCL_STATS_MODE_random-64 := -GMODE=0 -GLABELS=64 -GCOMMANDS=20000
CCL_STATS_MODE_random-1024 := -GMODE=0 -GLABELS=1024 -GCOMMANDS=20000
CCL_STATS_MODE_forward := -GMODE=1 -GLABELS=8
CCL_STATS_MODE_reuse := -GMODE=2 -GLABELS=8
CCL_STATS_MODE_stall := -GMODE=3 -GLABELS=8 -GCOMMANDS=6000
CCL_STATS_MODE_extreme := -GMODE=4 -GLABELS=1024
CCL_STATS_MODE_throughput := -GMODE=5 -GLABELS=1024 -GCOMMANDS=3000
CCL_STATS_MODE_reset := -GMODE=6 -GLABELS=8 -GCOMMANDS=4000
CCL_STATS_SEED_random := 41
CCL_STATS_SEED_random-64 := 42
CCL_STATS_SEED_random-1024 := 49
CCL_STATS_SEED_forward := 43
CCL_STATS_SEED_reuse := 44
CCL_STATS_SEED_stall := 45
CCL_STATS_SEED_extreme := 46
CCL_STATS_SEED_throughput := 47
CCL_STATS_SEED_reset := 48

CCL_STATS_TESTS := $(addprefix ccl-stats-,random random-64 random-1024 forward reuse stall extreme throughput reset)
TESTS += $(CCL_STATS_TESTS)

# Every state bit of the unit starts at a random value, so no test relies on
# an initial value that reset does not set.
$(addprefix test-,$(CCL_STATS_TESTS)): test-ccl-stats-%:
	@dv/scripts/run_sim.sh ccl-stats-$* $(LOG_DIR) $(CCL_STATS_SEED_$*) tb $(CCL_STATS_FILES) \
	  $(CCL_STATS_MODE_$*) $(call sim_random_init,$(CCL_STATS_SEED_$*),csw_ccl_stats)
