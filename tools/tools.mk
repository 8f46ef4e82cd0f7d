# Tool commands for the Makefile

# Simulator: compile and run in one call
SIM          := poppy sim
SIM_FLAGS    := --threads 1 --timescale 1ns/1ps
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
