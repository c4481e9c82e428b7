OUT_FILES := +incdir+rtl/include rtl/common/csw_fifo.v rtl/csw_twiddle_rom.v rtl/csw_out_csa.v rtl/csw_out_combine.v \
  rtl/csw_out_write.v rtl/csw_out.v dv/checkers/csw_out_checker.sv dv/checkers/csw_out_bind.sv \
  dv/checkers/csw_fifo_checker.sv dv/checkers/csw_fifo_bind.sv dv/units/out/csw_out_tb.sv
OUT_LARGE := -GAXI_DATA_WIDTH=256 -GSHARED_BINS=4096
OUT_SMALL := -GAXI_DATA_WIDTH=64 -GSHARED_BINS=1024
OUT_SCENARIOS := mixed spectral empty latency reset
OUT_TESTS := $(foreach scenario,$(OUT_SCENARIOS),out-$(scenario)-large out-$(scenario)-small)

TESTS += $(OUT_TESTS)

out_scenario = $(if $(findstring -mixed-,$(1)),0,$(if $(findstring -spectral-,$(1)),1,$(if $(findstring -empty-,$(1)),2,$(if $(findstring -latency-,$(1)),3,4))))
out_build = $(if $(findstring -large,$(1)),$(OUT_LARGE),$(OUT_SMALL))
out_seed = $(if $(findstring -large,$(1)),21,22)

$(addprefix test-,$(OUT_TESTS)): test-%:
	@dv/scripts/run_sim.sh $* $(LOG_DIR) $(call out_seed,$*) tb $(OUT_FILES) \
	  $(call out_build,$*) -GSCENARIO=$(call out_scenario,$*)
