CCL_MODEL_FILES := dv/ccl/model/csw_ccl_model_pkg.sv dv/ccl/model/csw_ccl_masks_pkg.sv \
  dv/ccl/model/csw_ccl_model_selftest.sv

TESTS += ccl-model-selftest

test-ccl-model-selftest:
	@dv/scripts/run_sim.sh ccl-model-selftest $(LOG_DIR) 41 tb $(CCL_MODEL_FILES)
