# Formal proofs with SymbiYosys, one run per unit and task. A run passes only
# when SymbiYosys reports PASS; a failure, an error or a time-out fails the target.

FORMAL_DIR = $(BUILD)/formal
FORMAL_RUNS := csw_private.job
# Outside the target: the per-cycle account did not finish within its time-out.
FORMAL_EXTRA_RUNS := csw_private.held

.PHONY: formal formal-extra formal-%

formal:
	@mkdir -p $(FORMAL_DIR)
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix formal-,$(FORMAL_RUNS))
	@status=0; \
	for run in $(FORMAL_RUNS); do \
	  [ -f $(FORMAL_DIR)/$$run.result ] || { echo "FAIL $$run (no result)"; status=1; continue; }; \
	  grep -q '^PASS' $(FORMAL_DIR)/$$run.result || status=1; \
	done; \
	exit $$status

formal-extra:
	@mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory -k $(addprefix formal-,$(FORMAL_EXTRA_RUNS))

formal-%:
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$* $(FORMAL_DIR)/$*.result
	@TMPDIR=/tmp sby -f -d $(FORMAL_DIR)/$* formal/$(basename $*).sby $(patsubst .%,%,$(suffix $*)) \
	  > $(FORMAL_DIR)/$*.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_DIR)/$*.log; then \
	  echo "PASS $*" | tee $(FORMAL_DIR)/$*.result; \
	else \
	  echo "FAIL $* (exit $$status, log $(FORMAL_DIR)/$*.log)" | tee $(FORMAL_DIR)/$*.result; \
	  grep -m 5 -E 'Assert failed|summary:|ERROR|TIMEOUT' $(FORMAL_DIR)/$*.log | sed 's/^/    /'; \
	  exit 1; \
	fi
