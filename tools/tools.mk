# Tool commands for the Makefile

# Simulator: compile and run in one call; a run ends at its 200th error, so a
# fault that fires an assertion every cycle cannot fill the disk
SIM          := poppy sim
SIM_FLAGS    := --threads 1 --timescale 1ns/1ps --stop-after-errors 200
SIM_RANDINIT  = --two-state=random:$(1) --two-state-module $(2)

# Synthesis front end: read the whole design, refuse latches, loops,
# undriven and multiply driven nets
ELAB         := gatesyn lint --rules chip --no-latches --portable

# Synthesis
SYNTH        := gatesyn

# Equivalence
EQUIV        := eqcheck

# Router
PNR          := laypnr
