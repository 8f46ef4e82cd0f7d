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

# Batches: one build runs many tests one after another, each row with its own
# seed and plusargs. A test's simulator call is recorded first (SIM_ROW as
# the runner and the simulator), so the row is exactly what the test gives.
SIM_BATCH    := poppy batch --plain
SIM_ROW      := tools/sim_row.sh
SIM_BATCH_RUN := tools/sim_batch.sh
