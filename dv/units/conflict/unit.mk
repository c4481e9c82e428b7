CONFLICT_FILES := +incdir+rtl/include rtl/common/csw_skid.v rtl/csw_conflict_tree.v rtl/csw_conflict_queue.v \
  rtl/csw_conflict.v dv/checkers/csw_conflict_checker.sv dv/checkers/csw_conflict_bind.sv \
  dv/checkers/csw_cover_conflict_checker.sv dv/checkers/csw_cover_conflict_bind.sv \
  dv/checkers/csw_skid_checker.sv dv/checkers/csw_skid_bind.sv \
  dv/units/conflict/csw_conflict_tb.sv
CONFLICT_LARGE := -GLANES=16 -GSHARED_BINS=4096 -GBANKS=16
CONFLICT_SMALL := -GLANES=4 -GSHARED_BINS=1024 -GBANKS=8
CONFLICT_SCENARIOS := merge replay throughput reset stress
CONFLICT_TESTS := $(foreach scenario,$(CONFLICT_SCENARIOS),conflict-$(scenario)-large conflict-$(scenario)-small)

TESTS += $(CONFLICT_TESTS)

conflict_scenario = $(if $(findstring -merge-,$(1)),0,$(if $(findstring -replay-,$(1)),1,$(if $(findstring -throughput-,$(1)),2,$(if $(findstring -reset-,$(1)),3,4))))
conflict_build = $(if $(findstring -large,$(1)),$(CONFLICT_LARGE),$(CONFLICT_SMALL))
conflict_seed = $(if $(findstring -large,$(1)),11,12)

$(addprefix test-,$(CONFLICT_TESTS)): test-%:
	@dv/scripts/run_sim.sh $* $(LOG_DIR) $(call conflict_seed,$*) tb $(CONFLICT_FILES) \
	  $(call conflict_build,$*) -GSCENARIO=$(call conflict_scenario,$*)
