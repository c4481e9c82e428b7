# Line, branch and covergroup coverage: every test of make test, built and run under Verilator.

COV_DIR := $(BUILD)/coverage
COV_SCRIPTS := dv/coverage/coverage.mk dv/coverage/plan.py dv/coverage/build.sh dv/coverage/run_test.sh
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_LIMIT := 90

# Test commands come from a dry run of the test targets, so seeds, parameters and
# plusargs stay exactly those of make test.
coverage:
	@command -v verilator >/dev/null || { echo "missing tool: verilator"; exit 1; }
	@rm -rf $(COV_DIR)/logs $(COV_DIR)/data $(COV_DIR)/results $(COV_DIR)/report
	@mkdir -p $(COV_DIR)/logs $(COV_DIR)/data $(COV_DIR)/results
	@$(MAKE) --no-print-directory -n LOG_DIR=$(COV_DIR)/logs $(addprefix test-,$(TESTS)) \
	  > $(COV_DIR)/dry_run.txt
	@$(PYTHON) dv/coverage/plan.py $(COV_DIR)/dry_run.txt $(COV_DIR) --expect $(words $(TESTS)) \
	  --random-init-form "$(call sim_random_init,SEED,MODULE)"
	-@$(MAKE) --no-print-directory -k -j$(JOBS) -f $(COV_DIR)/runs.mk all \
	  COV_BUILD=dv/coverage/build.sh COV_RUN=dv/coverage/run_test.sh \
	  COV_RUNTIME=$(COV_DIR)/runtime/stamp "COV_SCRIPTS=$(COV_SCRIPTS)"
	@$(PYTHON) dv/coverage/report.py $(COV_DIR) --exclusions $(COV_EXCLUSIONS) --limit $(COV_LIMIT) \
	  --known-issues $(KNOWN_ISSUES)
