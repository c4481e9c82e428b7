# SEED SWEEP (outside continuous integration)
REGRESS_TESTS ?= hist-random hist-hazard hot-bin write-stall spectral-random mixed \
  read-error write-error queue-overflow reset reset-reads reset-replay reset-flush \
  reset-readout reset-init race-w1c race-pop race-push mixed-random-init reset-random-init
REGRESS_BUILDS ?= $(BUILDS)
SEEDS ?= 20
SEED_START ?= 1
REGRESS_TIMEOUT ?= 3600
REGRESS_DIR := $(BUILD)/regress

regress_seeds := $(shell seq $(SEED_START) $$(( $(SEED_START) + $(SEEDS) - 1 )))
# Seeds outermost, so a sweep cut short has run every test on its first seeds
regress_runs := $(foreach seed,$(regress_seeds),$(foreach test,$(REGRESS_TESTS),\
  $(foreach build,$(REGRESS_BUILDS),$(build).$(test).$(seed))))

# Fields of a run BUILD.TEST.SEED
regress_field = $(word $(2),$(subst ., ,$(1)))
regress_name = top-$(call regress_field,$(1),1)-$(call regress_field,$(1),2)-seed$(call regress_field,$(1),3)
regress_test = $(patsubst %-random-init,%,$(call regress_field,$(1),2))
regress_known = dv/scripts/known_issue.sh $(KNOWN_ISSUES) top-$(1)-$(2) $(3) > /dev/null
regress_init = $(if $(filter %-random-init,$(call regress_field,$(1),2)),\
  $(call sim_random_init,$(call regress_field,$(1),3),csw_hist_$(call regress_field,$(1),1)))

.PHONY: regress
regress:
	@mkdir -p $(REGRESS_DIR)
	@for run in $(regress_runs); do \
	  build=$${run%%.*}; rest=$${run#*.}; \
	  rm -f $(REGRESS_DIR)/top-$$build-$${rest%.*}-seed$${rest##*.}.*; \
	done
	@echo "regress $(words $(regress_runs)) runs, $(JOBS) at once"
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix regress-run.,$(regress_runs))
	@$(MAKE) --no-print-directory regress-summary

# The table and failures of the runs named by the same variables, from the
# results already in REGRESS_DIR
.PHONY: regress-summary
regress-summary:
	@status=0; seconds=0; \
	printf '%-24s %-6s %5s %5s %5s %5s\n' test build runs pass fail known; \
	for build in $(REGRESS_BUILDS); do \
	  for test in $(REGRESS_TESTS); do \
	    runs=0; passed=0; failed=0; known=0; \
	    for seed in $(regress_seeds); do \
	      name=top-$$build-$$test-seed$$seed; \
	      runs=$$((runs + 1)); \
	      if grep -qs '^PASS' $(REGRESS_DIR)/$$name.result; then passed=$$((passed + 1)); \
	      elif [ -f $(REGRESS_DIR)/$$name.result ] && $(call regress_known,$$build,$$test,$(REGRESS_DIR)/$$name.log); then \
	        known=$$((known + 1)); \
	      else failed=$$((failed + 1)); fi; \
	    done; \
	    printf '%-24s %-6s %5d %5d %5d %5d\n' $$test $$build $$runs $$passed $$failed $$known; \
	  done; \
	done; \
	for run in $(regress_runs); do \
	  build=$${run%%.*}; rest=$${run#*.}; test=$${rest%.*}; seed=$${rest##*.}; \
	  name=top-$$build-$$test-seed$$seed; \
	  [ -f $(REGRESS_DIR)/$$name.seconds ] && seconds=$$((seconds + $$(cat $(REGRESS_DIR)/$$name.seconds))); \
	  grep -qs '^PASS' $(REGRESS_DIR)/$$name.result && continue; \
	  if [ -f $(REGRESS_DIR)/$$name.result ] && $(call regress_known,$$build,$$test,$(REGRESS_DIR)/$$name.log); then \
	    verdict="KNOWN ISSUE"; \
	  else verdict=FAILED; status=1; fi; \
	  cause=$$(grep -m 1 '^CSW_ERROR' $(REGRESS_DIR)/$$name.log 2>/dev/null); \
	  [ -n "$$cause" ] || cause=$$(grep -m 1 -i -E 'error|fatal|assert' $(REGRESS_DIR)/$$name.log 2>/dev/null); \
	  [ -n "$$cause" ] || cause=$$(sed -n 2p $(REGRESS_DIR)/$$name.result 2>/dev/null); \
	  [ -f $(REGRESS_DIR)/$$name.result ] || cause="did not run"; \
	  [ -n "$$cause" ] || cause="no result line"; \
	  printf '%s %s %s seed %s: %s\n' "$$verdict" $$test $$build $$seed "$$cause"; \
	done; \
	echo "$(words $(regress_runs)) runs, $$((seconds / 60)) minutes of simulation, logs in $(REGRESS_DIR)"; \
	[ $$status -eq 0 ] && echo "regress passed" || echo "regress failed"; \
	exit $$status

# One run. A run stopped by the wall clock gets a result file that gives the
# reason on its second line.
regress-run.%:
	@start=$$(date +%s); \
	timeout $(REGRESS_TIMEOUT) dv/scripts/run_sim.sh $(call regress_name,$*) $(REGRESS_DIR) \
	  $(call regress_field,$*,3) tb +incdir+rtl/include $(call top_define,$(call regress_field,$*,1)) \
	  -f rtl/$(call regress_field,$*,1).f $(TOP_MACROS) $(TOP_CHECKERS) $(TOP_TB_FILES) \
	  $(call regress_init,$*) +TEST=$(call regress_test,$*) +CASES=$(TOP_CASES) > /dev/null; \
	status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(REGRESS_DIR)/$(call regress_name,$*).seconds; \
	if [ $$status -eq 124 ]; then \
	  printf 'FAIL %s\nwall-clock time-out after %s s\n' $(call regress_name,$*) $(REGRESS_TIMEOUT) \
	    > $(REGRESS_DIR)/$(call regress_name,$*).result; \
	fi; \
	[ $$status -eq 0 ] || echo "FAIL $(call regress_name,$*)"; \
	exit $$status
