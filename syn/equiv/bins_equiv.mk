# SHARED BIN UNIT EQUIVALENCE (outside continuous integration)
# csw_bins split the side bin accumulate into carry-select parts after
# BINS_EQUIV_BASE, a change meant to keep its behaviour at its ports. Each run
# synthesizes the unit of BINS_EQUIV_BASE with the parameters of its build and
# proves the current RTL equal to that netlist after both are held in reset.
BINS_EQUIV_BASE := 2e3a09e
BINS_EQUIV_RUNS := csw_bins.large csw_bins.small
BINS_EQUIV_DIR = $(BUILD)/bins-equiv
BINS_EQUIV_SECONDS ?= 3600

.PHONY: bins-equiv bins-equiv-base
bins-equiv: bins-equiv-base
	-@$(MAKE) --no-print-directory -k -j$(words $(BINS_EQUIV_RUNS)) \
	  $(addprefix bins-equiv-,$(BINS_EQUIV_RUNS))
	@status=0; \
	for run in $(BINS_EQUIV_RUNS); do \
	  printf '%-20s %s\n' $$run "$$(cat $(BINS_EQUIV_DIR)/$$run/result 2>/dev/null || echo 'fail, did not finish')"; \
	  grep -q '^proved' $(BINS_EQUIV_DIR)/$$run/result 2>/dev/null || status=1; \
	done; \
	[ $$status -eq 0 ] && echo "bins-equiv passed against $(BINS_EQUIV_BASE)" || echo "bins-equiv failed"; \
	exit $$status

bins-equiv-base:
	@rm -rf $(BINS_EQUIV_DIR)/base
	@mkdir -p $(BINS_EQUIV_DIR)/base
	@git archive $(BINS_EQUIV_BASE) rtl | tar -x -C $(BINS_EQUIV_DIR)/base

bins-equiv-%:
	@[ -d $(BINS_EQUIV_DIR)/base/rtl ] || { echo "no base RTL, run make bins-equiv"; exit 1; }
	@rm -rf $(BINS_EQUIV_DIR)/$*
	@mkdir -p $(BINS_EQUIV_DIR)/$*/base
	@printf '+incdir+%s/base/rtl/include\n-y %s/base/rtl\n-y %s/base/rtl/common\n%s/base/rtl/%s.v\n' \
	  $(BINS_EQUIV_DIR) $(BINS_EQUIV_DIR) $(BINS_EQUIV_DIR) $(BINS_EQUIV_DIR) $(basename $*) \
	  > $(BINS_EQUIV_DIR)/$*/base/files.f
	@printf '+incdir+rtl/include\n-y rtl\n-y rtl/common\nrtl/%s.v\n' $(basename $*) \
	  > $(BINS_EQUIV_DIR)/$*/files.f
	@echo "bins-equiv $* started"
	@$(call synth_design,$(basename $*),$(BINS_EQUIV_DIR)/$*/base/files.f,$(SYNTH_SDC),$(BINS_EQUIV_DIR)/$*/base,$(call pnr_values,$*)) \
	  || { echo "fail, synthesis of the base, see base/synth.log" > $(BINS_EQUIV_DIR)/$*/result; exit 1; }
	@start=$$(date +%s); \
	$(call equiv_check_after_reset,$(BINS_EQUIV_SECONDS),$(basename $*),$(BINS_EQUIV_DIR)/$*/files.f,$(BINS_EQUIV_DIR)/$*/base/$(basename $*).v,$(BINS_EQUIV_DIR)/$*/base/stages,$(BINS_EQUIV_DIR)/$*/equiv,$(call pnr_values,$*)) \
	  > $(BINS_EQUIV_DIR)/$*/equiv.log 2>&1 && verdict=proved || verdict="not proved, see equiv.log"; \
	echo "$$verdict in $$(( $$(date +%s) - start )) s" > $(BINS_EQUIV_DIR)/$*/result; \
	echo "bins-equiv $* $$verdict"; \
	[ "$$verdict" = proved ]
