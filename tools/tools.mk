# SIMULATION
SIM := poppy sim
SIM_FLAGS := --timescale 1ns/1ps
SIM_SEED := --seed
SIM_TOP := --top
# $(call sim_random_init,SEED,MODULE): every state bit of MODULE starts at a random value
sim_random_init = --two-state=random:$(1) --two-state-module $(2)
# $(call gls_state_init,START): every flop of a netlist on the cell models starts
# at START, 0 or random:SEED. The two-state start of sim_random_init runs the
# netlist at a small fraction of the four-state speed.
gls_state_init = -initreg $(1)
# What the simulator prints when a concurrent assertion fails
SIM_ASSERT_MESSAGE := assertion failed

# GATE-LEVEL SIMULATION
# A synthesized netlist runs on the kit's cell models in four states. Without
# sim_random_init every flop and register file word starts at X. The models'
# specify blocks are switched off, which also drives their delayed pins
# straight from the cell inputs.
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v
GLS_SIM_FLAGS := -nospecify

# DESIGN READ
# $(call elab_design,TOP,FILE_LIST,MACRO_MODELS): no latch, loop, undriven or multiply driven net.
elab_design = gatesyn lint --top $(1) --rules chip --no-latches $(addprefix --ours ,$(3)) -f $(2)

# SYNTHESIS, LAYOUT AND EQUIVALENCE
# $(call synth_design,TOP,FILE_LIST,SDC,OUT_DIR[,NAME=VALUE ..]): netlist and reports at the
# slow corner, with the parameters of TOP overridden by the optional fifth argument
synth_design = gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) $(5) > $(4)/synth.log 2>&1
PNR_EXE := /usr/local/bin/laypnr
EQUIV := eqcheck
# $(call equiv_check,TOP,FILE_LIST,NETLIST,STAGES_DIR,WORK_DIR[,NAME=VALUE ..]): exit 0 only when
# the netlist is proved equal to the RTL
equiv_check = tools/equiv.sh $(1) $(2) $(3) $(4) $(5) $(6)
# $(call equiv_check_within,SECONDS,TOP,FILE_LIST,NETLIST,STAGES_DIR,WORK_DIR): the same, with
# a wall-clock budget of SECONDS in place of 900; a run out of budget exits 2
equiv_check_within = env EQUIV_BUDGET_S=$(1) tools/equiv.sh $(2) $(3) $(4) $(5) $(6)

# $(call equiv_check_after_reset,SECONDS,TOP,FILE_LIST,NETLIST,STAGES_DIR,WORK_DIR[,NAME=VALUE ..]):
# the same for a netlist synthesized from other RTL, compared after both hold rst_n low, with a
# wall-clock budget of SECONDS
equiv_check_after_reset = env EQUIV_RESET=rst_n EQUIV_BUDGET_S=$(1) tools/equiv.sh $(2) $(3) $(4) $(5) $(6) $(7)

# Tools the continuous integration checks need
TOOL_COMMANDS := poppy gatesyn
.PHONY: tool-check
tool-check:
	@for tool in $(TOOL_COMMANDS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
