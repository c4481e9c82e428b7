# CCL SEED SWEEP (outside continuous integration)
CCL_REGRESS_TESTS ?= ccl-uf-random ccl-uf-random-full ccl-uf-random-pool16 ccl-uf-stall \
  ccl-uf-long-stall ccl-uf-read-error ccl-uf-reset ccl-uf-deep ccl-uf-back-to-back ccl-random \
  ccl-mixed ccl-read-error ccl-write-error ccl-label-overflow ccl-reset ccl-errors ccl-corners \
  ccl-mixed-random-init ccl-reset-random-init ccl-filter ccl-masks ccl-sizes ccl-queue-overflow \
  ccl-uf-c1 ccl-uf-reset-pulse ccl-uf-row-bound-random ccl-uf-overflow-pool4 ccl-uf-overflow-pool5 \
  ccl-uf-overflow-pool8 ccl-uf-overflow-pool12 ccl-uf-overflow-pool16 ccl-registers ccl-smoke \
  ccl-bad-descriptor ccl-unmapped ccl-capacity-burst
CCL_REGRESS_DIR := $(BUILD)/regress-ccl
ccl_regress_seeds := $(shell seq $(SEED_START) $$(( $(SEED_START) + $(SEEDS) - 1 )))
ccl_regress_runs := $(foreach seed,$(ccl_regress_seeds),$(addsuffix .$(seed),$(CCL_REGRESS_TESTS)))

# Each run is one test target with CCL_SEED set, its log in a folder of its seed.
.PHONY: regress-ccl
regress-ccl:
	@rm -rf $(CCL_REGRESS_DIR)
	@echo "regress-ccl $(words $(ccl_regress_runs)) runs, $(JOBS) at once"
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix regress-ccl-run.,$(ccl_regress_runs))
	@status=0; passed=0; failed=0; \
	for run in $(ccl_regress_runs); do \
	  test=$${run%.*}; seed=$${run##*.}; \
	  if grep -qs '^PASS' $(CCL_REGRESS_DIR)/seed$$seed/$$test.result; then \
	    passed=$$((passed + 1)); \
	  else \
	    echo "FAILED $$test seed $$seed, see $(CCL_REGRESS_DIR)/seed$$seed/$$test.log"; \
	    failed=$$((failed + 1)); status=1; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	exit $$status

regress-ccl-run.%:
	@$(MAKE) --no-print-directory test-$(basename $*) CCL_SEED=$(patsubst .%,%,$(suffix $*)) \
	  LOG_DIR=$(CCL_REGRESS_DIR)/seed$(patsubst .%,%,$(suffix $*)) BUILD=$(BUILD) > /dev/null 2>&1 || true
