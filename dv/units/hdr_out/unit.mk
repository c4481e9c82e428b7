HDR_OUT_FILES := +incdir+rtl/include rtl/common/csw_fifo.v rtl/common/csw_skid.v \
  rtl/common/csw_write_retire.v rtl/csw_hdr_out.v \
  dv/hdr/checkers/csw_hdr_out_checker.sv dv/hdr/checkers/csw_hdr_out_bind.sv \
  dv/checkers/csw_fifo_checker.sv dv/checkers/csw_fifo_bind.sv \
  dv/checkers/csw_skid_checker.sv dv/checkers/csw_skid_bind.sv \
  dv/checkers/csw_write_retire_checker.sv dv/checkers/csw_write_retire_bind.sv \
  dv/units/hdr_out/tb_hdr_out.sv
HDR_OUT_MODE_random := -GMODE=0 -GJOBS=60
HDR_OUT_MODE_rate := -GMODE=1
HDR_OUT_MODE_reset := -GMODE=2 -GJOBS=60
HDR_OUT_MODE_errors := -GMODE=3 -GJOBS=200
HDR_OUT_MODE_backlog := -GMODE=4 -GJOBS=12
HDR_OUT_MODE_handover := -GMODE=5 -GJOBS=80
HDR_OUT_SEED_random := 61
HDR_OUT_SEED_rate := 62
HDR_OUT_SEED_reset := 63
HDR_OUT_SEED_errors := 64
HDR_OUT_SEED_backlog := 65
HDR_OUT_SEED_handover := 66

HDR_OUT_TESTS := $(foreach mode,random rate reset errors backlog handover,hdr-out-$(mode))
TESTS += $(HDR_OUT_TESTS)

$(addprefix test-,$(HDR_OUT_TESTS)): test-hdr-out-%:
	@dv/scripts/run_sim.sh hdr-out-$* $(LOG_DIR) $(HDR_OUT_SEED_$*) tb $(HDR_OUT_FILES) \
	  $(HDR_OUT_MODE_$*); \
	status=$$?; \
	grep -h '^CSW_MEASURE' $(LOG_DIR)/hdr-out-$*.log; \
	exit $$status
