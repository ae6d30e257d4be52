# Solingen-TDMR build and test

include tools/tools.mk
include tools/synth.mk

SEED ?= 1
BUILD ?= build
PYTHON ?= python3
CFG ?=
CFG_DEFINES = $(foreach kv,$(CFG),+define+SOL_$(kv))

# Plusargs for one unit testbench run, for example UNIT_ARGS=+acq_limit=200
UNIT_ARGS ?=

# Builds that lint and elaborate: the default and every parameter value one at a time, with +
# joining two settings of one build
BUILDS := default READERS=2+TRACKS=2 READERS=4 TRACKS=1 TRACKS=2 ISI_MEM=2 ISI_MEM=3 \
  WINDOWS=2 WINDOWS=3 WINDOWS=4 WINDOWS=5 WINDOWS=6 WINDOWS=7 LLR_W=5 LLR_W=7

# Unit testbenches run by make test
UNITS ?= sync row itc col regs itr fe eq2d trellis

vdefs = $(if $(filter default,$(1)),,$(foreach kv,$(subst +, ,$(1)),+define+SOL_$(kv)))
sdefs = $(if $(filter default,$(1)),,$(foreach kv,$(subst +, ,$(1)),-D SOL_$(kv)))

# Build that every tool must refuse, and the rule its message gives
REFUSED := READERS=2+TRACKS=3
REFUSAL := at least as many readers as tracks

$(shell mkdir -p $(BUILD))

.PHONY: all check lint lint-refused elab test test-units test-model test-top test-throughput vtest-top test-long unit-% vunit-% mutants formal coverage accuracy stages lock itr-seeds placement clean

all: lint elab test

# Lint every build with Verilator and slang
lint: $(addprefix lint-,$(BUILDS)) lint-refused
	@echo "lint: all builds clean"

# Check that lint and elaboration refuse more tracks than readers and name the rule
lint-refused:
	@echo "lint: $(REFUSED) refused"
	@! verilator --lint-only -Wall --top-module sol_top rtl/verilator.vlt -f rtl/sol.f -f rtl/sol_sim.f \
	  $(call vdefs,$(REFUSED)) > $(BUILD)/refused-verilator.log 2>&1 \
	  && grep -q "$(REFUSAL)" $(BUILD)/refused-verilator.log \
	  || { cat $(BUILD)/refused-verilator.log; echo "lint: Verilator did not refuse $(REFUSED)"; exit 1; }
	@! slang -q --top sol_top -f rtl/sol.f -f rtl/sol_sim.f $(call sdefs,$(REFUSED)) \
	  > $(BUILD)/refused-slang.log 2>&1 \
	  && grep -q "$(REFUSAL)" $(BUILD)/refused-slang.log \
	  || { cat $(BUILD)/refused-slang.log; echo "lint: slang did not refuse $(REFUSED)"; exit 1; }
	@! $(ELAB_CMD) $(call sdefs,$(REFUSED)) > $(BUILD)/refused-elab.log 2>&1 \
	  && grep -q "$(REFUSAL)" $(BUILD)/refused-elab.log \
	  || { cat $(BUILD)/refused-elab.log; echo "lint: elaboration did not refuse $(REFUSED)"; exit 1; }

lint-%:
	@echo "lint: $*"
	@verilator --lint-only -Wall --top-module sol_top rtl/verilator.vlt \
	  -f rtl/sol.f -f rtl/sol_sim.f $(call vdefs,$*) > $(BUILD)/lint-$*.log 2>&1 \
	  || { cat $(BUILD)/lint-$*.log; exit 1; }
	@slang -q --top sol_top -f rtl/sol.f -f rtl/sol_sim.f $(call sdefs,$*)

# Elaborate every build in synthesis and refuse latches, loops and bad drivers
elab: $(addprefix elab-,$(BUILDS))
	@echo "elab: all builds clean"

elab-%:
	@echo "elab: $*"
	@$(ELAB_CMD) $(call sdefs,$*) > $(BUILD)/elab-$*.log 2>&1 \
	  || { cat $(BUILD)/elab-$*.log; exit 1; }

test: test-units test-model test-top test-throughput

test-units:
	$(PYTHON) dv/run_units.py --jobs $(JOBS) --build $(BUILD)/units $(UNITS)

# Run the self-tests of the reference models
test-model:
	cd dv && $(PYTHON) model/test_detect.py
	cd dv && $(PYTHON) model/test_sample_path.py

test-top:
	SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS)" SIM_RANDOM_FLAGS="$(SIM_RANDOM)" \
	  $(PYTHON) dv/run_tests.py --suite default --build-dir $(BUILD)/top $(TOP_ARGS)

test-throughput:
	SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS)" SIM_RANDOM_FLAGS="$(SIM_RANDOM)" \
	  $(PYTHON) dv/run_tests.py --suite throughput --build-dir $(BUILD)/throughput $(TOP_ARGS)

vtest-top:
	VERILATOR=verilator $(PYTHON) dv/run_tests.py --verilator --suite default --build-dir $(BUILD)/vtop $(TOP_ARGS)

test-long:
	SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS)" SIM_RANDOM_FLAGS="$(SIM_RANDOM)" \
	  $(PYTHON) dv/run_tests.py --suite long --build-dir $(BUILD)/long $(TOP_ARGS)

# Compare the fixed-point BER with the double-precision model's, outside CI
accuracy:
	SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS)" SIM_RANDOM_FLAGS="$(SIM_RANDOM)" \
	  $(PYTHON) dv/run_accuracy.py --jobs 3 --build $(BUILD)/accuracy $(ACCURACY_ARGS)

# Phase error of the double-precision acquisition from block J to bit 100, outside CI
.PHONY: acq-budget
acq-budget:
	$(PYTHON) dv/run_acq_budget.py $(ACQ_BUDGET_ARGS)

# Studies of the accuracy run's sectors, outside CI: each stage from either model, and the
# timing lock at other loop gains (arguments in STAGES_ARGS and LOCK_ARGS)
stages:
	$(PYTHON) dv/run_stages.py --out $(BUILD)/stages.json $(STAGES_ARGS)

lock:
	$(PYTHON) dv/run_lock.py $(LOCK_ARGS)

# The timing recovery unit test over many stimulus seeds under Verilator, outside CI (arguments in
# ITR_SEEDS_ARGS, for example --high 5,4 --high 5,5 --seeds 256)
itr-seeds:
	@mkdir -p $(BUILD)/vunit-itr
	verilator --binary -j 2 --timing --assert -Wno-fatal -Wno-lint -Wno-style $(CFG_DEFINES) \
	  -f dv/unit/itr/tb.f --top-module sol_itr_tb -Mdir $(BUILD)/vunit-itr -o sim >/dev/null
	$(PYTHON) dv/run_itr_seeds.py --sim $(BUILD)/vunit-itr/sim --jobs 2 $(ITR_SEEDS_ARGS)

# Tracks placed off their written bits over 32 sweeps of the rate-0.94 channel, in the bit-exact model
PLACEMENT_ARGS ?= --snr 19 --snr 18.5
placement:
	$(PYTHON) dv/run_placement.py --out $(BUILD)/placement.json $(PLACEMENT_ARGS)

# Run one unit testbench in the simulator
unit-%:
	@mkdir -p $(BUILD)/unit-$*
	@echo "unit $*: simulator"
	$(SIM) $(SIM_FLAGS) $(CFG_DEFINES) -f dv/unit/$*/tb.f --top sol_$*_tb --seed $(SEED) $(UNIT_ARGS)

# Run one unit testbench under Verilator
vunit-%:
	@mkdir -p $(BUILD)/vunit-$*
	@echo "unit $*: Verilator"
	verilator --binary -j 0 --timing --assert -Wno-fatal -Wno-lint -Wno-style $(CFG_DEFINES) \
	  -f dv/unit/$*/tb.f --top-module sol_$*_tb -Mdir $(BUILD)/vunit-$* -o sim >/dev/null
	$(BUILD)/vunit-$*/sim +verilator+seed+$(SEED) $(UNIT_ARGS)

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants

formal:
	SIM="$(SIM) $(SIM_FLAGS)" VERILATOR=verilator $(PYTHON) dv/formal/run_formal.py --jobs 4 --build $(BUILD)/formal
	SIM="$(SIM) $(SIM_FLAGS)" VERILATOR=verilator $(PYTHON) dv/formal/run_formal.py --sim --build $(BUILD)/formal-sim

coverage:
	VERILATOR=verilator $(PYTHON) dv/coverage/run_coverage.py --all-builds --jobs 6 --build $(BUILD)/coverage

# Everything that CI runs, each step parallel inside
JOBS ?= $(shell nproc)

check:
	$(MAKE) --no-print-directory -j$(JOBS) lint elab
	$(MAKE) --no-print-directory test
	$(MAKE) --no-print-directory mutants
	$(MAKE) --no-print-directory -j2 formal coverage

clean:
	rm -rf $(BUILD)
