# Commands of the simulator, synthesis, router and equivalence checker.
# Everything else in the build names these through the variables below.

SIM := poppy sim
SIM_FLAGS := --timescale 1ns/1ps
SIM_SEED := --seed
SIM_TOP := --top

# Design read: no latch, no loop, no undriven or multiply driven net.
ELAB := gatesyn lint
ELAB_FLAGS := --rules chip --no-latches
ELAB_TOP := --top

SYNTH := gatesyn
PNR_EXE := /usr/local/bin/laypnr
EQUIV := eqcheck
