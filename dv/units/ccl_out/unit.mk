CCL_OUT_FILES := +incdir+rtl/include rtl/common/csw_fifo.v rtl/common/csw_skid.v \
  rtl/common/csw_write_retire.v rtl/csw_ccl_out.v \
  dv/ccl/checkers/csw_ccl_out_checker.sv dv/ccl/checkers/csw_ccl_out_bind.sv \
  dv/checkers/csw_fifo_checker.sv dv/checkers/csw_fifo_bind.sv \
  dv/checkers/csw_skid_checker.sv dv/checkers/csw_skid_bind.sv \
  dv/checkers/csw_write_retire_checker.sv dv/checkers/csw_write_retire_bind.sv \
  dv/units/ccl_out/tb_ccl_out.sv
CCL_OUT_MODE_random := -GMODE=0 -GJOBS=150
CCL_OUT_MODE_rate := -GMODE=1
CCL_OUT_MODE_reset := -GMODE=2 -GJOBS=100
CCL_OUT_MODE_short := -GMODE=3 -GJOBS=300
CCL_OUT_MODE_backlog := -GMODE=4 -GJOBS=6
CCL_OUT_SEED_random := 51
CCL_OUT_SEED_rate := 52
CCL_OUT_SEED_reset := 53
CCL_OUT_SEED_short := 54
CCL_OUT_SEED_backlog := 55

CCL_OUT_TESTS := $(foreach mode,random rate reset short backlog,ccl-out-$(mode))
TESTS += $(CCL_OUT_TESTS)

$(addprefix test-,$(CCL_OUT_TESTS)): test-ccl-out-%:
	@dv/scripts/run_sim.sh ccl-out-$* $(LOG_DIR) $(CCL_OUT_SEED_$*) tb $(CCL_OUT_FILES) \
	  $(CCL_OUT_MODE_$*)
