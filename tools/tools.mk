# Simulator, synthesis and equivalence commands; the rest of the build names none of them.

SIM := poppy sim
SIM_FLAGS := --timescale 1ns/1ps
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module $(2)

ELAB := gatesyn lint
ELAB_FLAGS := --rules chip --no-latches --blackbox shr_clock_gate

SYNTH := gatesyn
