CCL_TB_FILES := dv/common/csw_bus_if.sv dv/common/csw_register_pkg.sv dv/ccl/model/csw_ccl_model_pkg.sv \
  dv/ccl/model/csw_ccl_masks_pkg.sv dv/ccl/tb/csw_ccl_tb_pkg.sv dv/ccl/tb/csw_ccl_tb_env.sv \
  dv/ccl/tb/tb_ccl.sv
CCL_CHECKERS := $(sort $(wildcard dv/ccl/checkers/*_checker.sv)) \
  $(sort $(wildcard dv/ccl/checkers/*_bind.sv)) \
  $(foreach unit,fifo skid fetch axil_slave desc_queue done_queue write_retire,\
    dv/checkers/csw_$(unit)_checker.sv dv/checkers/csw_$(unit)_bind.sv)
CCL_MACROS := dv/macros/fakeregfile_128x64.v dv/macros/fakeram7_2048x39.v
CCL_SIM_FILES = -f rtl/ccl.f $(CCL_MACROS) $(CCL_CHECKERS) $(CCL_TB_FILES)

# Each test with its fixed seed
CCL_TOP_TESTS := registers:101 smoke:102 random:103 masks:104 mixed:105 sizes:106 filter:107 \
  bad-descriptor:108 queue-overflow:109 read-error:110 write-error:111 label-overflow:112 \
  unmapped:113 reset:114 measure-typical:115 measure-checkerboard:116 errors:117 \
  corners:118 capacity-burst:119 full-frame:120
ccl_name = $(word 1,$(subst :, ,$(1)))
ccl_seed = $(word 2,$(subst :, ,$(1)))

define ccl_test_rule
TESTS += ccl-$(1)$(if $(3),-random-init)
test-ccl-$(1)$(if $(3),-random-init):
	@dv/scripts/run_sim.sh ccl-$(1)$(if $(3),-random-init) $$(LOG_DIR) $$(or $$(CCL_SEED),$(2)) tb_ccl \
	  $$(CCL_SIM_FILES) $(3) +TEST=$(1); \
	status=$$$$?; \
	grep -h '^CSW_MEASURE' $$(LOG_DIR)/ccl-$(1)$(if $(3),-random-init).log; \
	exit $$$$status
endef

$(foreach test,$(CCL_TOP_TESTS),$(eval $(call ccl_test_rule,$(call ccl_name,$(test)),$(call ccl_seed,$(test)))))

# The mixed and reset tests again with every state bit of the design starting random
# CCL_SEED, when set, replaces every test's own seed (see regress-ccl).
$(eval $(call ccl_test_rule,mixed,205,$$(call sim_random_init,$$(or $$(CCL_SEED),205),csw_ccl)))
$(eval $(call ccl_test_rule,reset,214,$$(call sim_random_init,$$(or $$(CCL_SEED),214),csw_ccl)))
