# Tool bindings for the Makefile

SIM := poppy sim
SIM_FLAGS := --timescale 1ns/1ps
SIM_VERSION := poppy --version
SYNTH := gatesyn
SYNTH_LINT := gatesyn lint
EQUIV := eqcheck
PNR_EXE := laypnr
