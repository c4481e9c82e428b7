FORMAL_DIR = $(BUILD)/formal
FORMAL_RUNS_PRIVATE := csw_private.pipeline csw_private.lanes csw_private.stages csw_private.tree \
  csw_private.fifo csw_private.ledger csw_private.total csw_private.job csw_private.reach
FORMAL_RUNS_CONFLICT := csw_conflict.order csw_conflict.skid csw_conflict.b csw_conflict.c \
  csw_conflict.side csw_conflict.account csw_conflict.total
FORMAL_RUNS_BINS := csw_bins.prove csw_bins.reach
FORMAL_RUNS_JOINT := csw_joint.sums csw_joint.reach
FORMAL_RUNS_FETCH := csw_fetch.walk csw_fetch.issue csw_fetch.groups csw_fetch.strict csw_fetch.reach
FORMAL_RUNS := $(FORMAL_RUNS_PRIVATE) $(FORMAL_RUNS_CONFLICT) $(FORMAL_RUNS_BINS)
FORMAL_RUNS += $(FORMAL_RUNS_JOINT) $(FORMAL_RUNS_FETCH)
FORMAL_RUNS_CCL_LABELS := csw_ccl_labels.logs csw_ccl_labels.pool csw_ccl_labels.replay csw_ccl_labels.roots \
  csw_ccl_labels.own csw_ccl_labels.parents csw_ccl_labels.reach
FORMAL_RUNS += $(FORMAL_RUNS_CCL_LABELS)
FORMAL_RUNS_CCL_UF := csw_ccl_uf.sums csw_ccl_uf.ledger csw_ccl_uf.progress csw_ccl_uf.reach
FORMAL_RUNS += $(FORMAL_RUNS_CCL_UF)
# The open-class stack keeps its top entry in flops, at 16 entries of one-bit labels.
FORMAL_RUNS_CCL_STACK := csw_ccl_walk_stack.cached csw_ccl_walk_stack.data csw_ccl_walk_stack.reach
FORMAL_RUNS += $(FORMAL_RUNS_CCL_STACK)
# Outside the target: runs that did not finish within their time-out.
FORMAL_EXTRA_RUNS := csw_conflict.ledger csw_conflict.queues
# Also outside: the joint run deep enough for a clamp, which does not finish.
FORMAL_EXTRA_RUNS += csw_joint.deep
# And the private job run to depth 18 and the private ledger at 3 bits, which pass
# but too close to the time-out.
FORMAL_EXTRA_RUNS += csw_private.deep csw_private.ledgerwide
# And the union-find sums and cover at depth 60, deep enough for a job with a union,
# which do not finish.
FORMAL_EXTRA_RUNS += csw_ccl_uf.deep csw_ccl_uf.reachdeep

.PHONY: formal formal-extra formal-%

formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(patsubst %,$(FORMAL_DIR)/%.result,$(FORMAL_RUNS))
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

# The last cell statistics of the backend log give the asserts and covers that the
# solver sees, after the flow has dropped what the mode does not check.
formal-%:
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$* $(FORMAL_DIR)/$*.result
	@TMPDIR=/tmp sby -f -d $(FORMAL_DIR)/$* formal/$(basename $*).sby $(patsubst .%,%,$(suffix $*)) \
	  > $(FORMAL_DIR)/$*.log 2>&1; \
	status=$$?; reason=; \
	model=$(FORMAL_DIR)/$*/model; \
	mode=$$(awk '$$1 == "mode" { print $$2 }' $(FORMAL_DIR)/$*/config.sby 2>/dev/null); \
	stat_log=$$(ls $$model/design_smt2.log $$model/design_aiger.log $$model/design_btor*.log \
	  2>/dev/null | head -n 1); \
	counts=$$([ -n "$$stat_log" ] && awk '/^=== .* ===$$/ { block = 1; cells = 0; asserts = 0; covers = 0 } \
	  block && $$2 == "cells" { cells = 1 } block && $$2 == "$$assert" { asserts = $$1 } \
	  block && $$2 == "$$cover" { covers = $$1 } \
	  END { if (cells) print asserts, covers }' $$stat_log); \
	asserts=$${counts% *}; covers=$${counts#* }; \
	if [ $$status -ne 0 ] || ! grep -q 'DONE (PASS' $(FORMAL_DIR)/$*.log; then \
	  reason="exit $$status"; \
	elif grep -q -E 'conflicting drivers|Drivers conflicting' $$model/*.log 2>/dev/null; then \
	  reason="a net with conflicting drivers in the Yosys logs of $$model"; \
	elif grep -q -E 'Found and reported [1-9]' $$model/*.log 2>/dev/null; then \
	  reason="problems found by the Yosys check in $$model"; \
	elif ! grep -q 'Found and reported 0 problems' $$model/design_prep.log 2>/dev/null; then \
	  reason="no Yosys check result in $$model/design_prep.log"; \
	elif [ -z "$$counts" ]; then \
	  reason="no cell statistics in the backend log of $$model"; \
	elif [ "$$mode" = prove ] || [ "$$mode" = bmc ]; then \
	  [ "$$asserts" -gt 0 ] || reason="$$mode task without an assert in the model"; \
	elif [ "$$mode" = cover ]; then \
	  [ "$$covers" -gt 0 ] || reason="cover task without a cover in the model"; \
	else \
	  reason="unknown mode '$$mode' in $(FORMAL_DIR)/$*/config.sby"; \
	fi; \
	if [ -z "$$reason" ]; then \
	  echo "PASS $* ($$mode, $$asserts asserts, $$covers covers)" | tee $(FORMAL_DIR)/$*.result; \
	else \
	  echo "FAIL $* ($$reason, log $(FORMAL_DIR)/$*.log)" | tee $(FORMAL_DIR)/$*.result; \
	  grep -m 5 -E 'Assert failed|summary:|ERROR|TIMEOUT|conflicting|problems' $(FORMAL_DIR)/$*.log | \
	    sed 's/^/    /'; \
	  exit 1; \
	fi

# SIMULATION OF THE HARNESSES
# Each harness runs in the simulator on random legal inputs, with the same properties.
FORMAL_SIM_SEED := 21
FORMAL_SIM_CONFLICT := +incdir+rtl/include rtl/common/csw_skid.v rtl/csw_conflict_tree.v \
  rtl/csw_conflict_queue.v rtl/csw_conflict.v formal/csw_conflict_formal.sv formal/csw_conflict_sim_tb.sv
FORMAL_SIM_PRIVATE := +incdir+rtl/include rtl/common/csw_fifo.v rtl/common/csw_ram_1r1w.v \
  rtl/csw_private_tree.v rtl/csw_private_lane.v rtl/csw_private.v formal/csw_formal_hold.sv \
  formal/csw_private_formal.sv formal/csw_private_sim_tb.sv
FORMAL_SIM_BINS := +incdir+rtl/include rtl/common/csw_ram_1r1w.v rtl/csw_bins_bank.v rtl/csw_bins.v \
  formal/csw_bins_formal.sv formal/csw_bins_sim_tb.sv
FORMAL_SIM_FETCH := +incdir+rtl/include rtl/common/csw_fifo.v rtl/csw_fetch_align.v rtl/csw_fetch.v \
  formal/csw_fetch_formal.sv formal/csw_fetch_sim_tb.sv
FORMAL_SIM_JOINT := +incdir+rtl/include rtl/common/csw_fifo.v rtl/common/csw_ram_1r1w.v \
  rtl/common/csw_skid.v rtl/csw_private_tree.v rtl/csw_private_lane.v rtl/csw_private.v \
  rtl/csw_conflict_tree.v rtl/csw_conflict_queue.v rtl/csw_conflict.v rtl/csw_bins_bank.v \
  rtl/csw_bins.v formal/csw_formal_hold.sv formal/csw_joint_formal.sv formal/csw_joint_sim_tb.sv
FORMAL_SIM_TESTS := formal-sim-private formal-sim-conflict formal-sim-bins
FORMAL_SIM_TESTS += formal-sim-joint formal-sim-fetch
FORMAL_SIM_CCL_LABELS := rtl/common/csw_fifo.v rtl/common/csw_ram_1r1w.v rtl/csw_ccl_labels_pool.v \
  rtl/csw_ccl_labels.v formal/csw_ccl_labels_formal.sv formal/csw_ccl_labels_sim_tb.sv
FORMAL_SIM_TESTS += formal-sim-ccl-labels
FORMAL_SIM_CCL_UF := +incdir+rtl/include rtl/common/csw_fifo.v rtl/common/csw_ram_1r1w.v \
  rtl/common/csw_ram_1rw.v rtl/csw_ccl_walk_queue.v rtl/csw_ccl_walk_stack.v \
  rtl/csw_ccl_walk_look.v rtl/csw_ccl_walk.v rtl/csw_ccl_labels_pool.v rtl/csw_ccl_labels.v \
  rtl/csw_ccl_stats_terms.v rtl/csw_ccl_stats.v formal/csw_formal_hold.sv \
  formal/csw_ccl_uf_formal.sv formal/csw_ccl_uf_sim_stream.sv formal/csw_ccl_uf_sim_tb.sv
FORMAL_SIM_TESTS += formal-sim-ccl-uf

TESTS += $(FORMAL_SIM_TESTS)

.PHONY: formal-sim

formal-sim:
	@rm -f $(patsubst %,$(LOG_DIR)/%.result,$(FORMAL_SIM_TESTS))
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix test-,$(FORMAL_SIM_TESTS))
	@status=0; \
	for name in $(FORMAL_SIM_TESTS); do \
	  grep -q '^PASS' $(LOG_DIR)/$$name.result 2>/dev/null || status=1; \
	done; \
	exit $$status

test-formal-sim-conflict:
	@dv/scripts/run_sim.sh formal-sim-conflict $(LOG_DIR) $(FORMAL_SIM_SEED) tb $(FORMAL_SIM_CONFLICT)

test-formal-sim-private:
	@dv/scripts/run_sim.sh formal-sim-private $(LOG_DIR) $(FORMAL_SIM_SEED) tb $(FORMAL_SIM_PRIVATE)

test-formal-sim-bins:
	@dv/scripts/run_sim.sh formal-sim-bins $(LOG_DIR) $(FORMAL_SIM_SEED) tb $(FORMAL_SIM_BINS)

test-formal-sim-fetch:
	@dv/scripts/run_sim.sh formal-sim-fetch $(LOG_DIR) $(FORMAL_SIM_SEED) tb $(FORMAL_SIM_FETCH)

test-formal-sim-joint:
	@dv/scripts/run_sim.sh formal-sim-joint $(LOG_DIR) $(FORMAL_SIM_SEED) tb $(FORMAL_SIM_JOINT)

test-formal-sim-ccl-labels:
	@dv/scripts/run_sim.sh formal-sim-ccl-labels $(LOG_DIR) $(FORMAL_SIM_SEED) tb $(FORMAL_SIM_CCL_LABELS)

test-formal-sim-ccl-uf:
	@dv/scripts/run_sim.sh formal-sim-ccl-uf $(LOG_DIR) $(FORMAL_SIM_SEED) tb $(FORMAL_SIM_CCL_UF)
