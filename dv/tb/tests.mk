TOP_TB_FILES := dv/common/csw_bus_if.sv dv/common/csw_register_pkg.sv dv/model/csw_model_pkg.sv dv/tb/csw_tb_pkg.sv \
  dv/tb/csw_tb_env.sv dv/tb/csw_tb_top.sv
TOP_CHECKERS := $(sort $(wildcard dv/checkers/*_checker.sv)) $(sort $(wildcard dv/checkers/*_bind.sv))
TOP_MACROS := dv/macros/fakeregfile_128x64.v
TOP_CASES := dv/tests/cases

TOP_TESTS := registers hist-random hist-offsets hist-tiles hist-full-bins hist-flat \
  hist-private hist-wrap hist-wide-rows descriptor-reuse hist-sweep hist-hazard hot-bin write-stall spectral-random spectral-maximum mixed bad-descriptors read-error \
  write-error queue-overflow reset reset-reads reset-replay reset-flush reset-readout reset-init \
  measure measure-spectral measure-direct model-spectral race-w1c race-pop race-push

top_seed = $(if $(filter small,$(1)),2,1)
top_define = $(if $(filter small,$(1)),+define+CSW_SMALL)

define top_test_rule
TESTS += top-$(1)-$(2)
test-top-$(1)-$(2):
	@dv/scripts/run_sim.sh top-$(1)-$(2) $$(LOG_DIR) $(3) tb +incdir+rtl/include \
	  $(call top_define,$(1)) -f rtl/$(1).f $$(TOP_MACROS) $$(TOP_CHECKERS) $$(TOP_TB_FILES) \
	  +TEST=$(2) +CASES=$$(TOP_CASES); \
	status=$$$$?; \
	grep -h '^CSW_MEASURE' $$(LOG_DIR)/top-$(1)-$(2).log; \
	exit $$$$status
endef

$(foreach build,large small,$(foreach test,$(TOP_TESTS),\
  $(eval $(call top_test_rule,$(build),$(test),$(call top_seed,$(build),$(test))))))

# The mixed and reset tests again with every state bit of the design starting random
RANDOM_INIT_TESTS := mixed reset

define top_random_init_rule
TESTS += top-$(1)-$(2)-random-init
test-top-$(1)-$(2)-random-init:
	@dv/scripts/run_sim.sh top-$(1)-$(2)-random-init $$(LOG_DIR) $(3) tb +incdir+rtl/include \
	  $(call top_define,$(1)) -f rtl/$(1).f $$(TOP_MACROS) $$(TOP_CHECKERS) $$(TOP_TB_FILES) \
	  $$(call sim_random_init,$(3),csw_hist_$(1)) +TEST=$(2) +CASES=$$(TOP_CASES)
endef

$(foreach build,large small,$(foreach test,$(RANDOM_INIT_TESTS),\
  $(eval $(call top_random_init_rule,$(build),$(test),$(call top_seed,$(build),$(test))))))

# Regenerate the spectral cases; they are committed, so tests never run this.
.PHONY: spectral-cases
spectral-cases:
	$(PYTHON) dv/scripts/gen_spectral.py $(TOP_CASES)
