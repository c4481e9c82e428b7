HDR_TNR_FILES := +incdir+rtl/include rtl/common/csw_fifo.v rtl/common/csw_ram_1r1w.v \
  dv/macros/fakeregfile_128x64.v $(wildcard rtl/csw_hdr_multiply.v) rtl/csw_hdr_round.v \
  rtl/csw_hdr_set_select.v rtl/csw_hdr_tnr_window.v rtl/csw_hdr_tnr_blend.v rtl/csw_hdr_tnr.v \
  dv/hdr/checkers/csw_hdr_tnr_checker.sv dv/hdr/checkers/csw_hdr_tnr_bind.sv \
  dv/checkers/csw_fifo_checker.sv dv/checkers/csw_fifo_bind.sv \
  dv/units/hdr_tnr/tb_hdr_tnr.sv
# Line buffers of 32 groups keep most runs short; the full-size run has the
# shipped 512 groups, which the RAM wrapper builds from macros.
HDR_TNR_ARGS_borders := -GMODE=0 -GMAX_WIDTH=256
HDR_TNR_ARGS_jobs := -GMODE=1 -GMAX_WIDTH=256 -GJOBS=40
HDR_TNR_ARGS_errors := -GMODE=2 -GMAX_WIDTH=256 -GJOBS=48
HDR_TNR_ARGS_random := -GMODE=3 -GMAX_WIDTH=256 -GJOBS=80
HDR_TNR_ARGS_rate := -GMODE=4 -GMAX_WIDTH=4096
HDR_TNR_ARGS_full := -GMODE=5 -GMAX_WIDTH=4096 -GJOBS=6
HDR_TNR_ARGS_reset := -GMODE=6 -GMAX_WIDTH=256 -GJOBS=60
HDR_TNR_SEED_borders := 61
HDR_TNR_SEED_jobs := 62
HDR_TNR_SEED_errors := 63
HDR_TNR_SEED_random := 64
HDR_TNR_SEED_rate := 65
HDR_TNR_SEED_full := 66
HDR_TNR_SEED_reset := 67

HDR_TNR_TESTS := $(addprefix hdr-tnr-,borders jobs errors random rate full reset)
TESTS += $(HDR_TNR_TESTS)

$(addprefix test-,$(HDR_TNR_TESTS)): test-hdr-tnr-%:
	@dv/scripts/run_sim.sh hdr-tnr-$* $(LOG_DIR) $(HDR_TNR_SEED_$*) tb $(HDR_TNR_FILES) \
	  $(HDR_TNR_ARGS_$*) $(call sim_random_init,$(HDR_TNR_SEED_$*),csw_hdr_tnr)
