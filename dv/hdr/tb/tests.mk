HDR_ENV_FILES := dv/common/csw_bus_if.sv dv/common/csw_register_pkg.sv dv/common/csw_axi_memory_pkg.sv \
  dv/hdr/model/csw_hdr_model_pkg.sv dv/hdr/model/csw_hdr_scene_pkg.sv dv/hdr/tb/csw_hdr_tb_pkg.sv \
  dv/hdr/tb/csw_hdr_scene_tests_pkg.sv dv/hdr/tb/tb_hdr.sv
HDR_CHECKERS := $(sort $(wildcard dv/hdr/checkers/*_checker.sv)) \
  $(sort $(wildcard dv/hdr/checkers/*_bind.sv)) \
  $(foreach unit,fifo skid axil_slave desc_queue done_queue,\
    dv/checkers/csw_$(unit)_checker.sv dv/checkers/csw_$(unit)_bind.sv)
HDR_MACROS := dv/macros/fakeregfile_128x64.v
HDR_SIM_FILES = -f rtl/hdr.f $(HDR_MACROS) $(HDR_CHECKERS) $(HDR_ENV_FILES)

# Each test with its fixed seed
HDR_TOP_TESTS := registers:301 smoke:302 random:303 mixed:304 queue-overflow:305 \
  bad-descriptor:306 locked-set:307 read-error:308 read-error-edges:309 write-error:310 \
  unmapped:311 reset:312 alternate:313 widths:314 barrier:315 scene-static:316 \
  scene-noise:317 scene-moving:318 measure-e2:319 measure-e3t:320 measure-e4t:321 \
  measure-latency:322 read-error-backlog:323 read-error-long:324 read-error-follow:325
hdr_name = $(word 1,$(subst :, ,$(1)))
hdr_seed = $(word 2,$(subst :, ,$(1)))

define hdr_test_rule
TESTS += hdr-$(1)$(if $(3),-random-init)
test-hdr-$(1)$(if $(3),-random-init):
	@dv/scripts/run_sim.sh hdr-$(1)$(if $(3),-random-init) $$(LOG_DIR) $$(or $$(HDR_SEED),$(2)) tb_hdr \
	  $$(HDR_SIM_FILES) $(3) $$(HDR_PLUSARGS) +TEST=$(1); \
	status=$$$$?; \
	grep -h '^CSW_MEASURE' $$(LOG_DIR)/hdr-$(1)$(if $(3),-random-init).log; \
	exit $$$$status
endef

$(foreach test,$(HDR_TOP_TESTS),$(eval $(call hdr_test_rule,$(call hdr_name,$(test)),$(call hdr_seed,$(test)))))

# The mixed and reset tests again with every state bit of the design starting random
# HDR_SEED, when set, replaces every test's own seed (see regress-hdr).
$(eval $(call hdr_test_rule,mixed,404,$$(call sim_random_init,$$(or $$(HDR_SEED),404),csw_hdr)))
$(eval $(call hdr_test_rule,reset,412,$$(call sim_random_init,$$(or $$(HDR_SEED),412),csw_hdr)))
