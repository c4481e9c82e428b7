REGS_FILES = +incdir+rtl/include $(REGS_COMMON_FILES) $(REGS_COMMON_TB_FILES) rtl/csw_regs_check.v rtl/csw_regs_queue.v \
  rtl/csw_regs.v dv/checkers/csw_regs_checker.sv dv/checkers/csw_regs_bind.sv \
  dv/units/regs/csw_regs_tb.sv
REGS_LARGE := -GLANES=16 -GAXI_DATA_WIDTH=256 -GSHARED_BINS=4096 -GBANKS=16 -GPRIV_BINS=256
REGS_SMALL := -GLANES=4 -GAXI_DATA_WIDTH=64 -GSHARED_BINS=1024 -GBANKS=8 -GPRIV_BINS=64
REGS_SCENARIOS := access queue dispatch check done reset random overlap
REGS_TESTS := $(foreach scenario,$(REGS_SCENARIOS),regs-$(scenario)-large regs-$(scenario)-small)

TESTS += $(REGS_TESTS)

regs_scenario = $(if $(findstring -access-,$(1)),0,$(if $(findstring -queue-,$(1)),1,\
  $(if $(findstring -dispatch-,$(1)),2,$(if $(findstring -check-,$(1)),3,\
  $(if $(findstring -done-,$(1)),4,$(if $(findstring -reset-,$(1)),5,\
  $(if $(findstring -random-,$(1)),6,7)))))))
regs_build = $(if $(findstring -large,$(1)),$(REGS_LARGE),$(REGS_SMALL))
regs_seed = $(if $(findstring -large,$(1)),21,22)

$(addprefix test-,$(REGS_TESTS)): test-%:
	@dv/scripts/run_sim.sh $* $(LOG_DIR) $(call regs_seed,$*) tb $(REGS_FILES) \
	  $(call regs_build,$*) -GSCENARIO=$(strip $(call regs_scenario,$*))
