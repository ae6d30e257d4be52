# Tool bindings for the Makefile

SIM := poppy sim
SIM_FLAGS := --timescale 1ns/1ps
SIM_VERSION := poppy --version
SYNTH := gatesyn
SYNTH_LINT := gatesyn lint
EQUIV := eqcheck
PNR_EXE := laypnr

# Design elaboration that refuses latches, loops, undriven and multiply driven nets
ELAB_MACROS = $(addprefix --ours ,$(shell grep -v '^\#' rtl/macros/macros.f))
ELAB_CMD = $(SYNTH_LINT) --top sol_top --rules chip --no-latches $(ELAB_MACROS) -f rtl/sol.f

# Random start state of the design's registers
SIM_RANDOM = --two-state=random:$(SEED) --two-state-module sol_top
