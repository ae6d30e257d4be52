# Solingen-TDMR build and test

include tools/tools.mk

SEED ?= 1
BUILD ?= build
CFG ?=
CFG_DEFINES := $(foreach kv,$(CFG),+define+SOL_$(kv))

.PHONY: unit-% vunit-%

# Run one unit testbench in the simulator
unit-%:
	@mkdir -p $(BUILD)/unit-$*
	$(SIM) $(SIM_FLAGS) $(CFG_DEFINES) -f dv/unit/$*/tb.f --top sol_$*_tb --seed $(SEED)

# Run one unit testbench under Verilator
vunit-%:
	@mkdir -p $(BUILD)/vunit-$*
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(CFG_DEFINES) \
	  -f dv/unit/$*/tb.f --top-module sol_$*_tb -Mdir $(BUILD)/vunit-$* -o sim >/dev/null
	$(BUILD)/vunit-$*/sim +verilator+seed+$(SEED)
