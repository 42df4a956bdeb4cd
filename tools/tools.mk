# Simulator, synthesis and equivalence commands; the rest of the build names none of them.

SIM := poppy sim
SIM_FLAGS := --timescale 1ns/1ps --stop-after-errors 1000
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module $(2)

ELAB := gatesyn
ELAB_FLAGS := --rules chip --no-latches --portable --blackbox shr_clock_gate --empty-blackboxes

SYNTH := gatesyn

.PHONY: tools-check
tools-check:
	@command -v poppy >/dev/null || { echo "missing tool: simulator (poppy)" >&2; exit 1; }
	@command -v gatesyn >/dev/null || { echo "missing tool: synthesis (gatesyn)" >&2; exit 1; }
