# Solingen-TDMR build and test

include tools/tools.mk

SEED ?= 1
BUILD ?= build
PYTHON ?= python3
CFG ?=
CFG_DEFINES = $(foreach kv,$(CFG),+define+SOL_$(kv))

# Builds that lint and elaborate: the default and every parameter value one at a time
BUILDS := default READERS=2 READERS=4 TRACKS=1 TRACKS=2 ISI_MEM=2 ISI_MEM=3 \
  WINDOWS=2 WINDOWS=3 WINDOWS=4 WINDOWS=5 WINDOWS=6 WINDOWS=7 LLR_W=5 LLR_W=7

# Unit testbenches run by make test
UNITS ?= sync row itc regs itr

build_defines = $(if $(filter default,$(1)),,+define+SOL_$(1))

.PHONY: all lint elab test test-units test-top test-long unit-% vunit-% mutants clean

all: lint elab test

# Lint every build with Verilator and slang
lint:
	@mkdir -p $(BUILD)/lint
	@set -e; for b in $(BUILDS); do \
	  echo "lint: $$b"; \
	  verilator --lint-only -Wall --top-module sol_top -f rtl/verilator.vlt -f rtl/sol.f \
	    $(call build_defines,$$b) ; \
	  slang -q --top sol_top -f rtl/sol.f $(if $(filter default,$$b),,) \
	    $$(echo "$(call build_defines,$$b)" | sed 's/+define+/-D /') ; \
	done
	@echo "lint: all builds clean"

# Elaborate every build in synthesis and refuse latches, loops and bad drivers
elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for b in $(BUILDS); do \
	  echo "elab: $$b"; \
	  $(ELAB_CMD) $$(echo "$(call build_defines,$$b)" | sed 's/+define+/-D /') \
	    > $(BUILD)/elab/$$b.log 2>&1 || { cat $(BUILD)/elab/$$b.log; exit 1; }; \
	done
	@echo "elab: all builds clean"

test: test-units test-top

test-units:
	@set -e; for u in $(UNITS); do $(MAKE) --no-print-directory unit-$$u vunit-$$u; done

test-top:
	SIM="$(SIM) $(SIM_FLAGS)" VERILATOR=verilator $(PYTHON) dv/run_tests.py --suite default --build $(BUILD)/top

test-long:
	SIM="$(SIM) $(SIM_FLAGS)" VERILATOR=verilator $(PYTHON) dv/run_tests.py --suite long --build $(BUILD)/top

# Run one unit testbench in the simulator
unit-%:
	@mkdir -p $(BUILD)/unit-$*
	@echo "unit $*: simulator"
	$(SIM) $(SIM_FLAGS) $(CFG_DEFINES) -f dv/unit/$*/tb.f --top sol_$*_tb --seed $(SEED)

# Run one unit testbench under Verilator
vunit-%:
	@mkdir -p $(BUILD)/vunit-$*
	@echo "unit $*: Verilator"
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(CFG_DEFINES) \
	  -f dv/unit/$*/tb.f --top-module sol_$*_tb -Mdir $(BUILD)/vunit-$* -o sim >/dev/null
	$(BUILD)/vunit-$*/sim +verilator+seed+$(SEED)

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
