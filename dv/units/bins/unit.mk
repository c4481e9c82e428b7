BINS_SCENARIOS := forward random drain clamp reset
BINS_FILES := +incdir+rtl/include rtl/common/csw_ram_1r1w.v $(MACRO_MODELS) \
  rtl/csw_bins_bank.v rtl/csw_bins.v dv/checkers/csw_bins_checker.sv \
  dv/checkers/csw_bins_bind.sv dv/units/bins/tb_bins.sv
BINS_PARAMS_large := -GLANES=16 -GAXI_DATA_WIDTH=256 -GSHARED_BINS=4096 -GBANKS=16
BINS_PARAMS_small := -GLANES=4 -GAXI_DATA_WIDTH=64 -GSHARED_BINS=1024 -GBANKS=8
BINS_SEED_large := 11
BINS_SEED_small := 12

BINS_TESTS := $(foreach scenario,$(BINS_SCENARIOS),$(foreach build,large small,bins-$(scenario)-$(build)))
TESTS += $(BINS_TESTS)

$(addprefix test-,$(BINS_TESTS)): test-bins-%:
	@dv/scripts/run_sim.sh bins-$* $(LOG_DIR) $(BINS_SEED_$(lastword $(subst -, ,$*))) tb \
	  $(BINS_FILES) $(BINS_PARAMS_$(lastword $(subst -, ,$*))) +scenario=$(firstword $(subst -, ,$*))
