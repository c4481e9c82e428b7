CCL_RUNS_FILES := +incdir+rtl/include rtl/common/csw_fifo.v rtl/common/csw_skid.v \
  rtl/csw_ccl_runs_scan.v rtl/csw_ccl_runs_sums.v rtl/csw_ccl_runs.v \
  dv/ccl/checkers/csw_ccl_runs_checker.sv dv/ccl/checkers/csw_ccl_runs_bind.sv \
  dv/checkers/csw_fifo_checker.sv dv/checkers/csw_fifo_bind.sv \
  dv/checkers/csw_skid_checker.sv dv/checkers/csw_skid_bind.sv \
  dv/units/ccl_runs/tb_ccl_runs.sv
CCL_RUNS_MODE_random := -GMODE=0 -GJOBS=200
CCL_RUNS_MODE_rate := -GMODE=1
CCL_RUNS_MODE_reset := -GMODE=2 -GJOBS=120
CCL_RUNS_SEED_random := 41
CCL_RUNS_SEED_rate := 42
CCL_RUNS_SEED_reset := 43

CCL_RUNS_TESTS := $(foreach mode,random rate reset,ccl-runs-$(mode))
TESTS += $(CCL_RUNS_TESTS)

$(addprefix test-,$(CCL_RUNS_TESTS)): test-ccl-runs-%:
	@dv/scripts/run_sim.sh ccl-runs-$* $(LOG_DIR) $(CCL_RUNS_SEED_$*) tb $(CCL_RUNS_FILES) \
	  $(CCL_RUNS_MODE_$*)
