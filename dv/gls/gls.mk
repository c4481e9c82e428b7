GLS_BUILDS ?= large small
GLS_TEST ?= mixed
GLS_START_TEST ?= one-job
GLS_EQUIV_SECONDS ?= 3600
GLS_DIR := $(BUILD)/gls
GLS_LOG_DIR := $(GLS_DIR)/logs
GLS_RTL := $(wildcard rtl/*.v rtl/*.f rtl/common/*.v rtl/include/*)
GLS_MONITOR := dv/gls/csw_gls_monitor.sv dv/gls/csw_gls_bind.sv
GLS_RUNS := $(foreach build,$(GLS_BUILDS),gls-$(build)-$(GLS_TEST) gls-$(build)-x-start)

# The CCL block runs each of its tests twice on its netlist, once with every
# flop at 0 and once with every flop random at start, and once from X with
# the monitor. The macro models start at X in every run. GLS_BLOCKS drops the
# CCL block or the HIST builds.
GLS_BLOCKS ?= hist ccl
GLS_CCL_TESTS ?= smoke random errors reset label-overflow
GLS_CCL_STARTS := zero random
GLS_CCL_START_TEST ?= smoke
GLS_CCL_MONITOR := dv/gls/csw_gls_monitor.sv dv/gls/csw_gls_ccl_bind.sv
GLS_CCL_RUNS := $(foreach test,$(GLS_CCL_TESTS),$(foreach start,$(GLS_CCL_STARTS),gls-ccl-$(test)-$(start))) \
  gls-ccl-x-start
GLS_EQUIV_BUILDS := $(if $(filter hist,$(GLS_BLOCKS)),$(GLS_BUILDS)) $(if $(filter ccl,$(GLS_BLOCKS)),ccl)
GLS_ALL_RUNS := $(if $(filter hist,$(GLS_BLOCKS)),$(GLS_RUNS)) $(if $(filter ccl,$(GLS_BLOCKS)),$(GLS_CCL_RUNS))

gls_netlist = $(GLS_DIR)/$(1)/csw_hist_$(1).v
gls_sim = dv/scripts/run_sim.sh $(2) $(GLS_LOG_DIR) $(call top_seed,$(1)) tb $(GLS_SIM_FLAGS) \
  $(call top_define,$(1)) $(call gls_netlist,$(1)) $(GLS_CELLS) $(TOP_MACROS) $(TOP_TB_FILES)

.PHONY: gls gls-equiv $(GLS_RUNS) $(GLS_CCL_RUNS) $(addprefix gls-equiv-,$(GLS_BUILDS) ccl)

gls:
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -rf $(GLS_LOG_DIR)
	@mkdir -p $(GLS_LOG_DIR)
	-@$(MAKE) --no-print-directory -k $(GLS_ALL_RUNS)
	@dv/scripts/summary.sh $(GLS_LOG_DIR) /dev/null $(GLS_ALL_RUNS)

gls-equiv:
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -f $(foreach build,$(GLS_EQUIV_BUILDS),$(GLS_DIR)/$(build)/equiv.result)
	-@$(MAKE) --no-print-directory -k $(addprefix gls-equiv-,$(GLS_EQUIV_BUILDS))
	@status=0; \
	for build in $(GLS_EQUIV_BUILDS); do \
	  result=$(GLS_DIR)/$$build/equiv.result; \
	  if [ -f $$result ]; then cat $$result; else echo "$$build: no result"; fi; \
	  grep -q ': proved' $$result 2>/dev/null || status=1; \
	done; \
	exit $$status

define gls_equiv_rule
# The checker keeps its own budget. The timeout only guards against a run that
# ignores it.
gls-equiv-$(1): $(4)
	@echo "equivalence $(1), budget $(GLS_EQUIV_SECONDS) s"
	@start=$$$$(date +%s); \
	timeout $$$$(( $(GLS_EQUIV_SECONDS) + 300 )) $$(call equiv_check_within,$(GLS_EQUIV_SECONDS),$(2),$(3),$(4),$(GLS_DIR)/$(1)/stages,$(GLS_DIR)/$(1)/equiv) \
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
endef

$(foreach build,$(GLS_BUILDS),$(eval $(call gls_build_rules,$(build))))
$(foreach build,$(GLS_BUILDS),$(eval $(call gls_equiv_rule,$(build),csw_hist_$(build),rtl/$(build).f,$(call gls_netlist,$(build)))))

# CCL
# Each test keeps the seed it has in make test. The bound checkers stay out,
# as for the HIST builds, because the netlist has no RTL hierarchy.
GLS_CCL_NETLIST := $(GLS_DIR)/ccl/csw_ccl.v
gls_ccl_seed = $(call ccl_seed,$(filter $(1):%,$(CCL_TOP_TESTS)))
gls_ccl_sim = dv/scripts/run_sim.sh $(1) $(GLS_LOG_DIR) $(2) tb_ccl $(GLS_SIM_FLAGS) \
  $(GLS_CCL_NETLIST) $(GLS_CELLS) $(CCL_MACROS) $(CCL_TB_FILES)

$(GLS_CCL_NETLIST): $(GLS_RTL) $(wildcard syn/*.sdc) tools/synth.tcl
	@mkdir -p $(GLS_DIR)/ccl
	@echo "synth ccl"
	@$(call synth_design,csw_ccl,rtl/ccl.f,$(call synth_sdc,ccl),$(GLS_DIR)/ccl) \
	  || { rm -f $@; echo "synthesis of csw_ccl failed, see $(GLS_DIR)/ccl/synth.log"; exit 1; }

define gls_ccl_test_rule
gls-ccl-$(1)-zero: $(GLS_CCL_NETLIST)
	@$$(call gls_ccl_sim,$$@,$(2)) $$(call gls_state_init,0) +TEST=$(1)

gls-ccl-$(1)-random: $(GLS_CCL_NETLIST)
	@$$(call gls_ccl_sim,$$@,$(2)) $$(call gls_state_init,random:$(2)) +TEST=$(1)
endef

$(foreach test,$(GLS_CCL_TESTS),$(eval $(call gls_ccl_test_rule,$(test),$(call gls_ccl_seed,$(test)))))

# Four states with no start value, and the monitor bound into the testbench
gls-ccl-x-start: $(GLS_CCL_NETLIST)
	@$(call gls_ccl_sim,$@,$(call gls_ccl_seed,$(GLS_CCL_START_TEST))) $(GLS_CCL_MONITOR) \
	  +TEST=$(GLS_CCL_START_TEST)

$(eval $(call gls_equiv_rule,ccl,csw_ccl,rtl/ccl.f,$(GLS_CCL_NETLIST)))
