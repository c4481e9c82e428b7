BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3

include tools/tools.mk
export SIM SIM_FLAGS SIM_SEED SIM_TOP

LOG_DIR := $(BUILD)/logs
KNOWN_ISSUES := dv/known_issues.txt
MACRO_MODELS := dv/macros/fakeregfile_128x64.v
BUILDS := large small
CCL_MACRO_MODELS := dv/macros/fakeregfile_128x64.v dv/macros/fakeram7_2048x39.v
HDR_MACRO_MODELS := dv/macros/fakeregfile_128x64.v

# Each test fragment appends its names to TESTS and defines test-NAME.
TESTS :=
include $(sort $(wildcard dv/units/*/unit.mk))
include $(wildcard dv/tb/tests.mk)
include $(wildcard dv/tb/regress.mk)
include $(sort $(wildcard dv/ccl/*/*.mk))
include $(sort $(wildcard dv/hdr/*/*.mk))

# Coverage, formal proofs and protocol models
include $(wildcard dv/coverage/coverage.mk formal/formal.mk model/model.mk dv/gls/gls.mk)
include $(sort $(wildcard syn/equiv/*.mk))

.PHONY: all ci lint test elab coverage formal mutants synth pnr pnr-ccl model clean $(addprefix test-,$(TESTS))

all: lint test elab

# The checks that continuous integration runs
ci: lint test elab coverage formal mutants

# LINT
LINT_WAIVERS := rtl/lint_waivers.vlt
# Every Verilog source under rtl/ must keep the formatter's default layout. The
# formatter exits with success on a syntax error, so any message it prints fails.
LINT_FORMAT_FILES = $(shell find rtl -type f \( -name '*.v' -o -name '*.vh' -o -name '*.sv' \) | sort)
lint:
	@mkdir -p $(BUILD)/lint
	@command -v verible-verilog-format >/dev/null || { echo "missing tool: verible-verilog-format"; exit 1; }
	@[ -n "$(strip $(LINT_FORMAT_FILES))" ] || { echo "no RTL files found for the format check"; exit 1; }
	@echo "lint format rtl"; \
	status=0; \
	for file in $(LINT_FORMAT_FILES); do \
	  report=$$(verible-verilog-format --verify $$file 2>&1); \
	  if [ $$? -ne 0 ] || [ -n "$$report" ]; then \
	    echo "format differs: $$file"; \
	    [ -n "$$report" ] && echo "$$report"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
	@for build in $(BUILDS); do \
	  echo "lint verilator $$build"; \
	  verilator --lint-only -Wall $(LINT_WAIVERS) -f rtl/$$build.f $(MACRO_MODELS) \
	    --top-module csw_hist_$$build || exit 1; \
	  echo "lint slang $$build"; \
	  slang -q -f rtl/$$build.f $(MACRO_MODELS) --top csw_hist_$$build \
	    -Wextra -Wno-unused-but-set-net || exit 1; \
	done
	@echo "lint verilator ccl"
	@verilator --lint-only -Wall $(LINT_WAIVERS) -f rtl/ccl.f $(CCL_MACRO_MODELS) --top-module csw_ccl
	@echo "lint slang ccl"
	@slang -q -f rtl/ccl.f $(CCL_MACRO_MODELS) --top csw_ccl -Wextra -Wno-unused-but-set-net
	@echo "lint verilator hdr"
	@verilator --lint-only -Wall $(LINT_WAIVERS) -f rtl/hdr.f $(HDR_MACRO_MODELS) --top-module csw_hdr
	@echo "lint slang hdr"
	@slang -q -f rtl/hdr.f $(HDR_MACRO_MODELS) --top csw_hdr -Wextra -Wno-unused-but-set-net
	@echo "lint passed"

# SIMULATION
test:
	@rm -rf $(LOG_DIR)
	@mkdir -p $(LOG_DIR)
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix test-,$(TESTS))
	@dv/scripts/summary.sh $(LOG_DIR) $(KNOWN_ISSUES) $(TESTS)

# DESIGN READ
elab:
	@for build in $(BUILDS); do \
	  echo "elab $$build"; \
	  $(call elab_design,csw_hist_$$build,rtl/$$build.f,$(MACRO_MODELS)) || exit 1; \
	done
	@echo "elab ccl"
	@$(call elab_design,csw_ccl,rtl/ccl.f,$(CCL_MACRO_MODELS))
	@echo "elab hdr"
	@$(call elab_design,csw_hdr,rtl/hdr.f,$(HDR_MACRO_MODELS))
	@echo "elab passed"

# SYNTHESIS (outside continuous integration)
# With SYNTH_UNITS set, each unit is built alone with the parameters that the
# top level gives it in each build, for example
#   make synth SYNTH_UNITS="csw_bins csw_out" SYNTH_BUILDS=large
SYNTH_BUILDS ?= large small
SYNTH_UNITS ?=
SYNTH_SDC := syn/csw_hist.sdc
SYNTH_SDC_ccl := syn/csw_ccl.sdc
SYNTH_SDC_hdr := syn/csw_hdr.sdc
# $(call synth_sdc,BUILD): the constraints of the block that BUILD belongs to
synth_sdc = $(or $(SYNTH_SDC_$(1)),$(SYNTH_SDC))
SYNTH_VALUES_large := LANES=16 AXI_DATA_WIDTH=256 SHARED_BINS=4096 BANKS=16 PRIV_BINS=256
SYNTH_VALUES_small := LANES=4 AXI_DATA_WIDTH=64 SHARED_BINS=1024 BANKS=8 PRIV_BINS=64
SYNTH_PARAMS_csw_regs := LANES AXI_DATA_WIDTH SHARED_BINS BANKS PRIV_BINS
SYNTH_PARAMS_csw_fetch := LANES AXI_DATA_WIDTH
SYNTH_PARAMS_csw_index := LANES SHARED_BINS
SYNTH_PARAMS_csw_private := LANES SHARED_BINS PRIV_BINS
SYNTH_PARAMS_csw_conflict := LANES SHARED_BINS BANKS
SYNTH_PARAMS_csw_bins := LANES AXI_DATA_WIDTH SHARED_BINS BANKS
SYNTH_PARAMS_csw_out := AXI_DATA_WIDTH SHARED_BINS
# The CCL block has one build, named ccl for its units, for example
#   make synth SYNTH_UNITS=csw_ccl_walk SYNTH_BUILDS=ccl
SYNTH_VALUES_ccl := LANES=16 AXI_DATA_WIDTH=256 MAX_WIDTH=4096 MAX_HEIGHT=4096 LABELS=1024
SYNTH_PARAMS_csw_ccl_regs := LANES AXI_DATA_WIDTH MAX_WIDTH MAX_HEIGHT LABELS
SYNTH_PARAMS_csw_ccl_runs := LANES MAX_WIDTH
SYNTH_PARAMS_csw_ccl_walk := MAX_WIDTH LABELS
SYNTH_PARAMS_csw_ccl_labels := MAX_WIDTH LABELS
SYNTH_PARAMS_csw_ccl_stats := LABELS
SYNTH_PARAMS_csw_ccl_out := AXI_DATA_WIDTH
SYNTH_PARAMS_csw_ccl := LANES AXI_DATA_WIDTH MAX_WIDTH MAX_HEIGHT LABELS
# The HDR block has one build, named hdr for its units, for example
#   make synth SYNTH_UNITS=csw_hdr_tnr SYNTH_BUILDS=hdr
SYNTH_VALUES_hdr := LANES=8 AXI_DATA_WIDTH=256 MAX_WIDTH=4096 MAX_HEIGHT=4096 EXPOSURES=4 \
  PARAM_SETS=4
SYNTH_PARAMS_csw_hdr_regs := LANES MAX_WIDTH MAX_HEIGHT EXPOSURES PARAM_SETS
SYNTH_PARAMS_csw_hdr_fetch := LANES AXI_DATA_WIDTH MAX_WIDTH MAX_HEIGHT EXPOSURES PARAM_SETS
SYNTH_PARAMS_csw_hdr_merge := LANES EXPOSURES PARAM_SETS
SYNTH_PARAMS_csw_hdr_tnr := LANES MAX_WIDTH PARAM_SETS
SYNTH_PARAMS_csw_hdr_out := LANES AXI_DATA_WIDTH
SYNTH_PARAMS_csw_hdr := LANES AXI_DATA_WIDTH MAX_WIDTH MAX_HEIGHT EXPOSURES PARAM_SETS
synth_values = $(filter $(addsuffix =%,$(SYNTH_PARAMS_$(1))),$(SYNTH_VALUES_$(2)))
SYNTH_RUNS := $(foreach unit,$(SYNTH_UNITS),$(addprefix synth-$(unit).,$(SYNTH_BUILDS)))

synth:
ifeq ($(strip $(SYNTH_UNITS)),)
	@status=0; \
	for build in $(SYNTH_BUILDS); do \
	  mkdir -p $(BUILD)/synth/$$build; \
	  echo "synth $$build"; \
	  $(call synth_design,csw_hist_$$build,rtl/$$build.f,$(SYNTH_SDC),$(BUILD)/synth/$$build) \
	    || { echo "synthesis of $$build failed, see $(BUILD)/synth/$$build/synth.log"; status=1; continue; }; \
	  syn/summary.sh $(BUILD)/synth/$$build || status=1; \
	done; \
	exit $$status
else
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(SYNTH_RUNS)
	@status=0; \
	for run in $(patsubst synth-%,%,$(SYNTH_RUNS)); do \
	  echo "synth $$run"; \
	  [ "$$(cat $(BUILD)/synth/units/$$run/status 2>/dev/null)" = 0 ] \
	    || { echo "synthesis of $$run failed, see $(BUILD)/synth/units/$$run/synth.log"; status=1; continue; }; \
	  syn/summary.sh $(BUILD)/synth/units/$$run || status=1; \
	done; \
	exit $$status
endif

# The CCL block whole, at its shipped parameters
.PHONY: synth-ccl
synth-ccl:
	@mkdir -p $(BUILD)/synth/ccl
	@echo "synth ccl"
	@$(call synth_design,csw_ccl,rtl/ccl.f,$(call synth_sdc,ccl),$(BUILD)/synth/ccl) \
	  || { echo "synthesis of csw_ccl failed, see $(BUILD)/synth/ccl/synth.log"; exit 1; }
	@syn/summary.sh $(BUILD)/synth/ccl

# The HDR block whole, at its shipped parameters
.PHONY: synth-hdr
synth-hdr:
	@mkdir -p $(BUILD)/synth/hdr
	@echo "synth hdr"
	@$(call synth_design,csw_hdr,rtl/hdr.f,$(call synth_sdc,hdr),$(BUILD)/synth/hdr) \
	  || { echo "synthesis of csw_hdr failed, see $(BUILD)/synth/hdr/synth.log"; exit 1; }
	@syn/summary.sh $(BUILD)/synth/hdr

# One unit alone, in a folder of its own; its sub-modules are found by file name.
synth-%:
	@rm -rf $(BUILD)/synth/units/$*
	@mkdir -p $(BUILD)/synth/units/$*
	@printf '+incdir+rtl/include\n-y rtl\n-y rtl/common\nrtl/%s.v\n' $(basename $*) \
	  > $(BUILD)/synth/units/$*/files.f
	@$(call synth_design,$(basename $*),$(BUILD)/synth/units/$*/files.f,$(call synth_sdc,$(patsubst .%,%,$(suffix $*))),$(BUILD)/synth/units/$*,$(call synth_values,$(basename $*),$(patsubst .%,%,$(suffix $*)))); \
	status=$$?; echo $$status > $(BUILD)/synth/units/$*/status; exit $$status

# LAYOUT (outside continuous integration)
# Past 40,000 cells the layout runs unit by unit from one config and SDC. A run
# named UNIT.BUILD synthesizes the unit alone with the parameters of that build,
# lays it out by the stock flow, times it at both corners, checks the routing
# and proves the routed netlist equal to the RTL. Reduced-size runs and their
# parameter sets are defined in syn/layout/runs.mk.
# The CCL units run in the ccl build. Its csw_fetch has the parameters of the
# large build, so csw_fetch.large stands for both blocks. The CCL block is
# also laid out whole (csw_ccl.ccl), and make pnr-ccl runs its runs alone.
PNR_UNITS := csw_regs csw_fetch csw_index csw_private csw_conflict csw_bins csw_out
PNR_CCL_UNITS := csw_ccl_regs csw_ccl_runs csw_ccl_walk csw_ccl_labels csw_ccl_stats csw_ccl_out csw_ccl
include $(wildcard syn/layout/runs.mk)
PNR_CCL_RUNS := $(addsuffix .ccl,$(PNR_CCL_UNITS))
PNR_RUNS ?= $(filter-out $(PNR_EXCLUDED_RUNS),$(foreach unit,$(PNR_UNITS),$(addprefix $(unit).,$(BUILDS))) \
  $(PNR_EXTRA_RUNS) $(PNR_CCL_RUNS))

# Runs at once, limited by cores and by about 4 GB of free memory a run, and
# the router threads of each run so that the total fits the cores.
ifndef PNR_JOBS
PNR_MEMORY_GB := $(shell awk '$$1 == "MemAvailable:" {print int($$2 / 1048576)}' /proc/meminfo)
PNR_JOBS := $(shell jobs=$$(( $(PNR_MEMORY_GB) / 4 )); cores=$$(( $(JOBS) / 2 )); \
  [ $$cores -lt $$jobs ] && jobs=$$cores; [ $$jobs -lt 1 ] && jobs=1; echo $$jobs)
endif
ifndef PNR_CORES
PNR_CORES := $(shell cores=$$(( $(JOBS) / $(PNR_JOBS) )); [ $$cores -lt 1 ] && cores=1; echo $$cores)
endif

PNR_CONFIG := $(CURDIR)/syn/layout/config.mk
# The flow runs its steps one at a time, because its makefile misses some
# prerequisites under -j (2_1_floorplan.sdc) and stopped before the floorplan.
pnr_flow = $(MAKE) --no-print-directory -j1 -C $(BUILD)/pnr/$(1) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(basename $(1)) WORK_HOME=. OPENROAD_EXE=$(PNR_EXE) \
  NUM_CORES=$(PNR_CORES) SYNTH_NETLIST_FILES=$(CURDIR)/$(BUILD)/synth/units/$(1)/$(basename $(1)).v
pnr_values = $(call synth_values,$(basename $(1)),$(patsubst .%,%,$(suffix $(1))))

# Each run leaves one result line, so a run that stopped early shows as unfinished.
pnr:
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set"; exit 1; }
	@for run in $(PNR_RUNS); do rm -f $(BUILD)/pnr/$$run/result; done
	@echo "pnr $(words $(PNR_RUNS)) runs, $(PNR_JOBS) at once with $(PNR_CORES) cores each"
	-@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) PNR_JOBS=$(PNR_JOBS) PNR_CORES=$(PNR_CORES) \
	  $(addprefix pnr-,$(PNR_RUNS))
	@status=0; \
	for run in $(PNR_RUNS); do \
	  if [ -s $(BUILD)/pnr/$$run/result ]; then \
	    printf '%-28s %s\n' $$run "$$(cat $(BUILD)/pnr/$$run/result)"; \
	    grep -q '^pass,' $(BUILD)/pnr/$$run/result || status=1; \
	  else \
	    printf '%-28s %s\n' $$run "fail, did not finish"; status=1; \
	  fi; \
	done; \
	[ $$status -eq 0 ] && echo "pnr passed" || echo "pnr failed"; \
	exit $$status

pnr-ccl:
	@$(MAKE) --no-print-directory pnr PNR_RUNS="$(PNR_CCL_RUNS)"

pnr-%:
	@rm -rf $(BUILD)/pnr/$*
	@mkdir -p $(BUILD)/pnr/$*
	@echo "pnr $* started"
	@$(MAKE) --no-print-directory synth-$* || { echo "fail, synthesis" > $(BUILD)/pnr/$*/result; exit 1; }
	@$(call pnr_flow,$*) finish > $(BUILD)/pnr/$*/flow.log 2>&1 \
	  || { echo "fail, layout stopped, see flow.log" > $(BUILD)/pnr/$*/result; exit 1; }
	@$(call pnr_flow,$*) run RUN_SCRIPT=$(CURDIR)/syn/layout/signoff.tcl > $(BUILD)/pnr/$*/signoff.log 2>&1 \
	  || { echo "fail, sign-off timing stopped, see signoff.log" > $(BUILD)/pnr/$*/result; exit 1; }
	@status=0; \
	syn/layout/check.sh $(BUILD)/pnr/$* $(basename $*) > $(BUILD)/pnr/$*/check.log || status=1; \
	figures=$$(tail -n 1 $(BUILD)/pnr/$*/check.log); \
	$(call equiv_check,$(basename $*),$(BUILD)/synth/units/$*/files.f,$(BUILD)/pnr/$*/results/asap7/$(basename $*)/base/6_final.v,$(BUILD)/synth/units/$*/stages,$(BUILD)/pnr/$*/equiv,$(call pnr_values,$*)) \
	  > $(BUILD)/pnr/$*/equiv.log 2>&1 && equivalence=proved || { equivalence="not proved"; status=1; }; \
	[ $$status -eq 0 ] && verdict=pass || verdict=fail; \
	echo "$$verdict, $$figures, equivalence $$equivalence" > $(BUILD)/pnr/$*/result; \
	echo "pnr $* $$verdict"; \
	exit $$status

# MUTANTS
# Deliberate test bugs from mutants/table.tsv, each applied to a copy of the repository.
mutants:
	@BUILD=$(BUILD) SIM_ASSERT_MESSAGE='$(SIM_ASSERT_MESSAGE)' mutants/run.sh $(MUTANTS)

# REGISTER UNIT EQUIVALENCE (outside continuous integration)
# The register units took their AXI4-Lite slave, byte merge and queues from
# rtl/common at the commit after REGS_EQUIV_BASE, a change meant to keep their
# behaviour. Each run synthesizes the unit of REGS_EQUIV_BASE with the
# parameters of its build and proves the current RTL equal to that netlist.
# The CCL base takes the VERSION value of its first release (1.0), the one
# change of behaviour that followed.
REGS_EQUIV_BASE := 304c254
# The checker gave no answer for csw_regs within 3,600 s, so the HIST runs
# go through regs-seq-equiv below.
REGS_EQUIV_RUNS := csw_ccl_regs.ccl
REGS_EQUIV_DIR = $(BUILD)/regs-equiv
REGS_EQUIV_SECONDS ?= 3600

.PHONY: regs-equiv regs-equiv-base
regs-equiv: regs-equiv-base
	-@$(MAKE) --no-print-directory -k -j$(words $(REGS_EQUIV_RUNS)) \
	  $(addprefix regs-equiv-,$(REGS_EQUIV_RUNS))
	@status=0; \
	for run in $(REGS_EQUIV_RUNS); do \
	  printf '%-20s %s\n' $$run "$$(cat $(REGS_EQUIV_DIR)/$$run/result 2>/dev/null || echo 'fail, did not finish')"; \
	  grep -q '^proved' $(REGS_EQUIV_DIR)/$$run/result 2>/dev/null || status=1; \
	done; \
	[ $$status -eq 0 ] && echo "regs-equiv passed against $(REGS_EQUIV_BASE)" || echo "regs-equiv failed"; \
	exit $$status

regs-equiv-base:
	@rm -rf $(REGS_EQUIV_DIR)/base
	@mkdir -p $(REGS_EQUIV_DIR)/base
	@git archive $(REGS_EQUIV_BASE) rtl | tar -x -C $(REGS_EQUIV_DIR)/base
	@sed -i -e "s/VERSION_MAJOR = 16'd0;/VERSION_MAJOR = 16'd1;/" \
	  -e "s/VERSION_MINOR = 16'd1;/VERSION_MINOR = 16'd0;/" $(REGS_EQUIV_DIR)/base/rtl/csw_ccl_regs.v
	@grep -q "VERSION_MAJOR = 16'd1;" $(REGS_EQUIV_DIR)/base/rtl/csw_ccl_regs.v \
	  || { echo "the CCL base VERSION was not set"; exit 1; }

regs-equiv-%:
	@rm -rf $(REGS_EQUIV_DIR)/$*
	@mkdir -p $(REGS_EQUIV_DIR)/$*/base
	@printf '+incdir+%s/base/rtl/include\n-y %s/base/rtl\n-y %s/base/rtl/common\n%s/base/rtl/%s.v\n' \
	  $(REGS_EQUIV_DIR) $(REGS_EQUIV_DIR) $(REGS_EQUIV_DIR) $(REGS_EQUIV_DIR) $(basename $*) \
	  > $(REGS_EQUIV_DIR)/$*/base/files.f
	@printf '+incdir+rtl/include\n-y rtl\n-y rtl/common\nrtl/%s.v\n' $(basename $*) \
	  > $(REGS_EQUIV_DIR)/$*/files.f
	@echo "regs-equiv $* started"
	@$(call synth_design,$(basename $*),$(REGS_EQUIV_DIR)/$*/base/files.f,$(SYNTH_SDC),$(REGS_EQUIV_DIR)/$*/base,$(call pnr_values,$*)) \
	  || { echo "fail, synthesis of the base, see base/synth.log" > $(REGS_EQUIV_DIR)/$*/result; exit 1; }
	@start=$$(date +%s); \
	$(call equiv_check_after_reset,$(REGS_EQUIV_SECONDS),$(basename $*),$(REGS_EQUIV_DIR)/$*/files.f,$(REGS_EQUIV_DIR)/$*/base/$(basename $*).v,$(REGS_EQUIV_DIR)/$*/base/stages,$(REGS_EQUIV_DIR)/$*/equiv,$(call pnr_values,$*)) \
	  > $(REGS_EQUIV_DIR)/$*/equiv.log 2>&1 && verdict=proved || verdict="not proved, see equiv.log"; \
	echo "$$verdict in $$(( $$(date +%s) - start )) s" > $(REGS_EQUIV_DIR)/$*/result; \
	echo "regs-equiv $* $$verdict"; \
	[ "$$verdict" = proved ]

# The same comparison by the open tools for csw_regs in both builds: a
# sequential equivalence check of the two RTL versions from the reset state
# (scripts/seq_equiv.sh).
REGS_SEQ_EQUIV_RUNS := csw_regs.large csw_regs.small
REGS_EQUIV_COMMON := $(addprefix rtl/common/,csw_axil_slave.v csw_byte_merge.v csw_desc_queue.v \
  csw_done_queue.v)

.PHONY: regs-seq-equiv
regs-seq-equiv: regs-equiv-base
	-@$(MAKE) --no-print-directory -k -j$(words $(REGS_SEQ_EQUIV_RUNS)) \
	  $(addprefix regs-seq-equiv-,$(REGS_SEQ_EQUIV_RUNS))
	@status=0; \
	for run in $(REGS_SEQ_EQUIV_RUNS); do \
	  printf '%-20s %s\n' $$run "$$(cat $(REGS_EQUIV_DIR)/seq-$$run/result 2>/dev/null || echo 'fail, did not finish')"; \
	  grep -q '^proved' $(REGS_EQUIV_DIR)/seq-$$run/result 2>/dev/null || status=1; \
	done; \
	[ $$status -eq 0 ] && echo "regs-seq-equiv passed against $(REGS_EQUIV_BASE)" || echo "regs-seq-equiv failed"; \
	exit $$status

regs-seq-equiv-%:
	@[ -d $(REGS_EQUIV_DIR)/base/rtl ] || { echo "no base RTL, run make regs-seq-equiv"; exit 1; }
	@echo "regs-seq-equiv $* started"
	@start=$$(date +%s); \
	scripts/seq_equiv.sh $(basename $*) $(REGS_EQUIV_DIR)/seq-$* "$(call pnr_values,$*)" \
	  $(REGS_EQUIV_DIR)/base/rtl/$(basename $*)*.v -- rtl/$(basename $*)*.v $(REGS_EQUIV_COMMON) \
	  > $(REGS_EQUIV_DIR)/seq-$*.log 2>&1 && verdict=proved || verdict="not proved, see seq-$*.log"; \
	mkdir -p $(REGS_EQUIV_DIR)/seq-$*; \
	echo "$$verdict in $$(( $$(date +%s) - start )) s" > $(REGS_EQUIV_DIR)/seq-$*/result; \
	echo "regs-seq-equiv $* $$verdict"; \
	[ "$$verdict" = proved ]

clean:
	rm -rf $(BUILD)
