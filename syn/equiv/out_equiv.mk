# CCL OUTPUT UNIT EQUIVALENCE (outside continuous integration)
# csw_ccl_out took its retirement queue from rtl/common after OUT_EQUIV_BASE,
# a change meant to keep its behaviour. The run synthesizes the unit of
# OUT_EQUIV_BASE with the parameters of the ccl build and proves the current
# RTL equal to that netlist after both are held in reset.
OUT_EQUIV_BASE := 817b729
OUT_EQUIV_RUN := csw_ccl_out.ccl
OUT_EQUIV_DIR = $(BUILD)/out-equiv
OUT_EQUIV_SECONDS ?= 3600

.PHONY: out-equiv
out-equiv:
	@rm -rf $(OUT_EQUIV_DIR)
	@mkdir -p $(OUT_EQUIV_DIR)/base
	@git archive $(OUT_EQUIV_BASE) rtl | tar -x -C $(OUT_EQUIV_DIR)/base
	@printf '+incdir+%s/base/rtl/include\n-y %s/base/rtl\n-y %s/base/rtl/common\n%s/base/rtl/%s.v\n' \
	  $(OUT_EQUIV_DIR) $(OUT_EQUIV_DIR) $(OUT_EQUIV_DIR) $(OUT_EQUIV_DIR) $(basename $(OUT_EQUIV_RUN)) \
	  > $(OUT_EQUIV_DIR)/base/files.f
	@printf '+incdir+rtl/include\n-y rtl\n-y rtl/common\nrtl/%s.v\n' $(basename $(OUT_EQUIV_RUN)) \
	  > $(OUT_EQUIV_DIR)/files.f
	@echo "out-equiv $(OUT_EQUIV_RUN) against $(OUT_EQUIV_BASE) started"
	@$(call synth_design,$(basename $(OUT_EQUIV_RUN)),$(OUT_EQUIV_DIR)/base/files.f,$(call synth_sdc,ccl),$(OUT_EQUIV_DIR)/base,$(call pnr_values,$(OUT_EQUIV_RUN))) \
	  || { echo "fail, synthesis of the base, see $(OUT_EQUIV_DIR)/base/synth.log"; exit 1; }
	@start=$$(date +%s); \
	$(call equiv_check_after_reset,$(OUT_EQUIV_SECONDS),$(basename $(OUT_EQUIV_RUN)),$(OUT_EQUIV_DIR)/files.f,$(OUT_EQUIV_DIR)/base/$(basename $(OUT_EQUIV_RUN)).v,$(OUT_EQUIV_DIR)/base/stages,$(OUT_EQUIV_DIR)/equiv,$(call pnr_values,$(OUT_EQUIV_RUN))) \
	  > $(OUT_EQUIV_DIR)/equiv.log 2>&1 && verdict=proved || verdict="not proved, see $(OUT_EQUIV_DIR)/equiv.log"; \
	echo "$$verdict in $$(( $$(date +%s) - start )) s" > $(OUT_EQUIV_DIR)/result; \
	echo "out-equiv $(OUT_EQUIV_RUN) $$verdict"; \
	[ "$$verdict" = proved ]
