CCL_REGS_FILES = +incdir+rtl/include $(REGS_COMMON_FILES) $(REGS_COMMON_TB_FILES) rtl/csw_ccl_regs_queue.v \
  rtl/csw_ccl_regs.v dv/ccl/checkers/csw_ccl_regs_checker.sv dv/ccl/checkers/csw_ccl_regs_bind.sv \
  dv/units/ccl_regs/csw_ccl_regs_tb.sv
CCL_REGS_SHIPPED := -GLANES=16 -GAXI_DATA_WIDTH=256 -GMAX_WIDTH=4096 -GMAX_HEIGHT=4096 -GLABELS=1024
CCL_REGS_SMALL := -GLANES=4 -GAXI_DATA_WIDTH=64 -GMAX_WIDTH=32 -GMAX_HEIGHT=20 -GLABELS=8
CCL_REGS_SCENARIOS := access queue dispatch check done reset random overlap
CCL_REGS_TESTS := $(addprefix ccl-regs-,$(CCL_REGS_SCENARIOS)) ccl-regs-check-small \
  ccl-regs-reset-small

TESTS += $(CCL_REGS_TESTS)

ccl_regs_scenario = $(if $(findstring -access,$(1)),0,$(if $(findstring -queue,$(1)),1,\
  $(if $(findstring -dispatch,$(1)),2,$(if $(findstring -check,$(1)),3,\
  $(if $(findstring -done,$(1)),4,$(if $(findstring -reset,$(1)),5,\
  $(if $(findstring -random,$(1)),6,7)))))))
ccl_regs_build = $(if $(findstring -small,$(1)),$(CCL_REGS_SMALL),$(CCL_REGS_SHIPPED))
ccl_regs_seed = $(if $(findstring -small,$(1)),32,31)

$(addprefix test-,$(CCL_REGS_TESTS)): test-%:
	@dv/scripts/run_sim.sh $* $(LOG_DIR) $(call ccl_regs_seed,$*) tb $(CCL_REGS_FILES) \
	  $(call ccl_regs_build,$*) -GSCENARIO=$(strip $(call ccl_regs_scenario,$*))
