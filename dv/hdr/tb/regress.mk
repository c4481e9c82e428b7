# HDR SEED SWEEP (outside continuous integration)
HDR_REGRESS_TESTS ?= hdr-random hdr-mixed hdr-read-error hdr-read-error-edges hdr-read-error-backlog \
  hdr-read-error-long hdr-read-error-follow hdr-write-error \
  hdr-reset hdr-alternate hdr-widths hdr-barrier hdr-bad-descriptor hdr-queue-overflow \
  hdr-locked-set hdr-unmapped hdr-smoke hdr-mixed-random-init hdr-reset-random-init
HDR_REGRESS_DIR := $(BUILD)/regress-hdr
hdr_regress_seeds := $(shell seq $(SEED_START) $$(( $(SEED_START) + $(SEEDS) - 1 )))
hdr_regress_runs := $(foreach seed,$(hdr_regress_seeds),$(addsuffix .$(seed),$(HDR_REGRESS_TESTS)))

# Each run is one test target with HDR_SEED set, its log in a folder of its seed.
.PHONY: regress-hdr
regress-hdr:
	@rm -rf $(HDR_REGRESS_DIR)
	@echo "regress-hdr $(words $(hdr_regress_runs)) runs, $(JOBS) at once"
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix regress-hdr-run.,$(hdr_regress_runs))
	@status=0; passed=0; failed=0; \
	for run in $(hdr_regress_runs); do \
	  test=$${run%.*}; seed=$${run##*.}; \
	  if grep -qs '^PASS' $(HDR_REGRESS_DIR)/seed$$seed/$$test.result; then \
	    passed=$$((passed + 1)); \
	  else \
	    echo "FAILED $$test seed $$seed, see $(HDR_REGRESS_DIR)/seed$$seed/$$test.log"; \
	    failed=$$((failed + 1)); status=1; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	exit $$status

regress-hdr-run.%:
	@$(MAKE) --no-print-directory test-$(basename $*) HDR_SEED=$(patsubst .%,%,$(suffix $*)) \
	  LOG_DIR=$(HDR_REGRESS_DIR)/seed$(patsubst .%,%,$(suffix $*)) BUILD=$(BUILD) > /dev/null 2>&1 || true
