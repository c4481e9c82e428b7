HDR_MODEL_FILES := dv/common/csw_bus_if.sv dv/common/csw_register_pkg.sv \
  dv/hdr/model/csw_hdr_model_pkg.sv dv/hdr/model/csw_hdr_scene_pkg.sv \
  dv/hdr/model/csw_hdr_model_selftest.sv

TESTS += hdr-model-selftest

test-hdr-model-selftest:
	@dv/scripts/run_sim.sh hdr-model-selftest $(LOG_DIR) 43 tb $(HDR_MODEL_FILES)
