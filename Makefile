# Coswig-HIST build and test entry points.

BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3

include tools/tools.mk
export SIM SIM_FLAGS SIM_SEED SIM_TOP

LOG_DIR := $(BUILD)/logs
KNOWN_ISSUES := dv/known_issues.txt
MACRO_MODELS := dv/macros/fakeregfile_128x64.v
BUILDS := large small

# Each test fragment appends its names to TESTS and defines test-NAME.
TESTS :=
include $(sort $(wildcard dv/units/*/unit.mk))
include $(wildcard dv/tb/tests.mk)

.PHONY: all ci lint test elab coverage formal mutants synth pnr model clean $(addprefix test-,$(TESTS))

all: lint test elab

# Per-landing checks, as run by continuous integration
ci: lint test elab

# LINT
LINT_WAIVERS := rtl/lint_waivers.vlt
lint:
	@mkdir -p $(BUILD)/lint
	@for build in $(BUILDS); do \
	  echo "lint verilator $$build"; \
	  verilator --lint-only -Wall $(LINT_WAIVERS) -f rtl/$$build.f $(MACRO_MODELS) \
	    --top-module csw_hist_$$build || exit 1; \
	  echo "lint slang $$build"; \
	  slang -q -f rtl/$$build.f $(MACRO_MODELS) --top csw_hist_$$build \
	    -Wextra -Wno-unused-but-set-net || exit 1; \
	done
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
	@echo "elab passed"

# SYNTHESIS (outside continuous integration)
SYNTH_BUILDS ?= large small
synth:
	@for build in $(SYNTH_BUILDS); do \
	  mkdir -p $(BUILD)/synth/$$build; \
	  echo "synth $$build"; \
	  $(call synth_design,csw_hist_$$build,rtl/$$build.f,syn/csw_hist.sdc,$(BUILD)/synth/$$build) || exit 1; \
	  syn/summary.sh $(BUILD)/synth/$$build || exit 1; \
	done

# MUTANTS
# Deliberate test bugs from mutants/table.tsv, each applied to a copy of the repository.
mutants:
	@BUILD=$(BUILD) mutants/run.sh

clean:
	rm -rf $(BUILD)
