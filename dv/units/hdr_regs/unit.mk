HDR_REGS_FILES = +incdir+rtl/include $(REGS_COMMON_FILES) $(REGS_COMMON_TB_FILES) \
  rtl/csw_hdr_regs_queue.v rtl/csw_hdr_regs_sets.v rtl/csw_hdr_regs.v \
  dv/hdr/checkers/csw_hdr_regs_checker.sv dv/hdr/checkers/csw_hdr_regs_bind.sv \
  dv/units/hdr_regs/csw_hdr_regs_tb.sv
HDR_REGS_SHIPPED := -GLANES=8 -GMAX_WIDTH=4096 -GMAX_HEIGHT=4096 -GEXPOSURES=4 -GPARAM_SETS=4
HDR_REGS_SMALL := -GLANES=8 -GMAX_WIDTH=64 -GMAX_HEIGHT=20 -GEXPOSURES=2 -GPARAM_SETS=2
HDR_REGS_SCENARIOS := access queue dispatch check lock done reset random overlap
HDR_REGS_TESTS := $(addprefix hdr-regs-,$(HDR_REGS_SCENARIOS)) hdr-regs-check-small \
  hdr-regs-lock-small

TESTS += $(HDR_REGS_TESTS)

hdr_regs_scenario = $(if $(findstring -access,$(1)),0,$(if $(findstring -queue,$(1)),1,\
  $(if $(findstring -dispatch,$(1)),2,$(if $(findstring -check,$(1)),3,\
  $(if $(findstring -lock,$(1)),4,$(if $(findstring -done,$(1)),5,\
  $(if $(findstring -reset,$(1)),6,$(if $(findstring -random,$(1)),7,8))))))))
hdr_regs_build = $(if $(findstring -small,$(1)),$(HDR_REGS_SMALL),$(HDR_REGS_SHIPPED))
hdr_regs_seed = $(if $(findstring -small,$(1)),52,51)
# The reset and random tests start every state bit of the unit at a random value.
hdr_regs_init = $(if $(filter hdr-regs-reset hdr-regs-random,$(1)),\
  $(call sim_random_init,$(call hdr_regs_seed,$(1)),csw_hdr_regs))

$(addprefix test-,$(HDR_REGS_TESTS)): test-%:
	@dv/scripts/run_sim.sh $* $(LOG_DIR) $(call hdr_regs_seed,$*) tb $(HDR_REGS_FILES) \
	  $(call hdr_regs_build,$*) -GSCENARIO=$(strip $(call hdr_regs_scenario,$*)) \
	  $(call hdr_regs_init,$*)
