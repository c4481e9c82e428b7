PRIVATE_SOURCES := +incdir+rtl/include +incdir+dv/units/private \
  rtl/common/csw_fifo.v rtl/common/csw_ram_1r1w.v \
  rtl/csw_private_tree.v rtl/csw_private_lane.v rtl/csw_private.v \
  $(MACRO_MODELS) dv/checkers/csw_private_checker.sv dv/checkers/csw_private_bind.sv \
  dv/checkers/csw_cover_private_checker.sv dv/checkers/csw_cover_private_bind.sv \
  dv/checkers/csw_fifo_checker.sv dv/checkers/csw_fifo_bind.sv \
  dv/units/private/csw_private_tb.sv
PRIVATE_LARGE := -GLANES=16 -GSHARED_BINS=4096 -GPRIV_BINS=256
PRIVATE_SMALL := -GLANES=4 -GSHARED_BINS=1024 -GPRIV_BINS=64
PRIVATE_CASES := spacing flush-race hot-sweep pipeline-full back-to-back random throughput \
  completion reset model-flush-then-sibling model-next-job-after-flush \
  sweep-race end-race threshold
PRIVATE_SEED := 7

PRIVATE_TESTS := $(foreach case,$(PRIVATE_CASES),private-$(case)-large private-$(case)-small)
TESTS += $(PRIVATE_TESTS)

define private_rule
test-private-$(1)-$(2):
	@dv/scripts/run_sim.sh private-$(1)-$(2) $$(LOG_DIR) $$(PRIVATE_SEED) tb \
	  $$(PRIVATE_SOURCES) $$(PRIVATE_$(3)) +TEST=$(1)
endef

$(foreach case,$(PRIVATE_CASES),$(eval $(call private_rule,$(case),large,LARGE)))
$(foreach case,$(PRIVATE_CASES),$(eval $(call private_rule,$(case),small,SMALL)))
