COV_DIR := $(BUILD)/coverage
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_COVER_WAIVERS := dv/coverage/cover_waivers.txt
COV_LIMIT := 90

# Every test of both blocks runs. The report counts the ccl- tests for Coswig-CCL and
# the others for Coswig-HIST, and gates each block on its own tests.
# The three top-level testbenches take longest to build, so a test of each starts first,
# the full-frame CCL test among them because it runs longest.
# The lists are expanded late, because test fragments included after this one add to TESTS.
# Coswig-HDR's tests stay out until its own coverage gate is set.
COV_TESTS = $(filter-out hdr-%,$(TESTS))
COV_FIRST = $(firstword $(filter top-large-%,$(TESTS))) $(firstword $(filter top-small-%,$(TESTS))) \
  $(filter ccl-full-frame,$(TESTS))
COV_ORDER = $(COV_FIRST) $(filter-out $(COV_FIRST),$(COV_TESTS))

# The test targets run as in make test, with sim.sh in place of the simulator and
# Verilator's own random initial state, so seeds, parameters and plusargs stay the same.
coverage:
	@command -v verilator >/dev/null || { echo "missing tool: verilator"; exit 1; }
	@rm -rf $(COV_DIR)
	@mkdir -p $(COV_DIR)/logs
	-@$(MAKE) --no-print-directory -k -j$(JOBS) LOG_DIR=$(COV_DIR)/logs COV_DIR=$(COV_DIR) \
	  SIM=dv/coverage/sim.sh SIM_FLAGS= SIM_TOP=--top SIM_SEED=--seed \
	  'sim_random_init=+verilator+rand+reset+2' $(addprefix test-,$(COV_ORDER))
	@status=0; \
	dv/scripts/summary.sh $(COV_DIR)/logs $(KNOWN_ISSUES) $(COV_TESTS) || status=1; \
	dv/coverage/report.sh $(COV_DIR) $(COV_EXCLUSIONS) $(COV_COVER_WAIVERS) $(COV_LIMIT) $(COV_TESTS) || status=1; \
	exit $$status
