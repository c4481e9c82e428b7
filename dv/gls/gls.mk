GLS_BUILDS ?= large small
GLS_TEST ?= mixed
GLS_START_TEST ?= one-job
GLS_EQUIV_SECONDS ?= 3600
GLS_DIR := $(BUILD)/gls
GLS_LOG_DIR := $(GLS_DIR)/logs
GLS_RTL := $(wildcard rtl/*.v rtl/*.f rtl/common/*.v rtl/include/*)
GLS_MONITOR := dv/gls/csw_gls_monitor.sv dv/gls/csw_gls_bind.sv
GLS_RUNS := $(foreach build,$(GLS_BUILDS),gls-$(build)-$(GLS_TEST) gls-$(build)-x-start)

gls_netlist = $(GLS_DIR)/$(1)/csw_hist_$(1).v
gls_sim = dv/scripts/run_sim.sh $(2) $(GLS_LOG_DIR) $(call top_seed,$(1)) tb $(GLS_SIM_FLAGS) \
  $(call top_define,$(1)) $(call gls_netlist,$(1)) $(GLS_CELLS) $(TOP_MACROS) $(TOP_TB_FILES)

.PHONY: gls gls-equiv $(GLS_RUNS) $(addprefix gls-equiv-,$(GLS_BUILDS))

gls:
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -rf $(GLS_LOG_DIR)
	@mkdir -p $(GLS_LOG_DIR)
	-@$(MAKE) --no-print-directory -k $(GLS_RUNS)
	@dv/scripts/summary.sh $(GLS_LOG_DIR) /dev/null $(GLS_RUNS)

gls-equiv:
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -f $(foreach build,$(GLS_BUILDS),$(GLS_DIR)/$(build)/equiv.result)
	-@$(MAKE) --no-print-directory -k $(addprefix gls-equiv-,$(GLS_BUILDS))
	@status=0; \
	for build in $(GLS_BUILDS); do \
	  result=$(GLS_DIR)/$$build/equiv.result; \
	  if [ -f $$result ]; then cat $$result; else echo "$$build: no result"; fi; \
	  grep -q ': proved' $$result 2>/dev/null || status=1; \
	done; \
	exit $$status

define gls_build_rules
$(call gls_netlist,$(1)): $(GLS_RTL) $(wildcard syn/*.sdc) tools/synth.tcl
	@mkdir -p $(GLS_DIR)/$(1)
	@echo "synth $(1)"
	@$$(call synth_design,csw_hist_$(1),rtl/$(1).f,$$(SYNTH_SDC),$(GLS_DIR)/$(1)) \
	  || { rm -f $$@; echo "synthesis of $(1) failed, see $(GLS_DIR)/$(1)/synth.log"; exit 1; }

gls-$(1)-$(GLS_TEST): $(call gls_netlist,$(1))
	@$$(call gls_sim,$(1),$$@) +TEST=$(GLS_TEST) +CASES=$(TOP_CASES)

# Four states with no random start, and the monitor bound into the testbench
gls-$(1)-x-start: $(call gls_netlist,$(1))
	@$$(call gls_sim,$(1),$$@) $(GLS_MONITOR) +TEST=$(GLS_START_TEST) +CASES=$(TOP_CASES)

# The checker keeps its own budget. The timeout only guards against a run that
# ignores it.
gls-equiv-$(1): $(call gls_netlist,$(1))
	@echo "equivalence $(1), budget $(GLS_EQUIV_SECONDS) s"
	@start=$$$$(date +%s); \
	timeout $$$$(( $(GLS_EQUIV_SECONDS) + 300 )) $$(call equiv_check_within,$(GLS_EQUIV_SECONDS),csw_hist_$(1),rtl/$(1).f,$(call gls_netlist,$(1)),$(GLS_DIR)/$(1)/stages,$(GLS_DIR)/$(1)/equiv) \
	  > $(GLS_DIR)/$(1)/equiv.log 2>&1; \
	status=$$$$?; \
	seconds=$$$$(( $$$$(date +%s) - start )); \
	case $$$$status in \
	  0) verdict="proved equal to the RTL" ;; \
	  1) verdict="FAILED, not equal to the RTL" ;; \
	  2) verdict="FAILED, no answer" ;; \
	  124) verdict="FAILED, stopped 300 s past its budget" ;; \
	  *) verdict="FAILED, the check did not run (exit $$$$status)" ;; \
	esac; \
	echo "$(1): $$$$verdict after $$$$seconds s of a $(GLS_EQUIV_SECONDS) s budget, see $(GLS_DIR)/$(1)/equiv" \
	  | tee $(GLS_DIR)/$(1)/equiv.result; \
	exit $$$$status
endef

$(foreach build,$(GLS_BUILDS),$(eval $(call gls_build_rules,$(build))))
