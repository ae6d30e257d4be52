# Synthesis, layout and equivalence recipes

SYNTH ?= gatesyn
PNR_EXE ?= laypnr
EQUIV ?= eqcheck
BUILD ?= build

SYN_DIR = $(BUILD)/synth
SYN_THREADS ?= $(shell nproc)
SYN_CFG_DEFINES = $(foreach kv,$(CFG),SOL_$(kv))

# Slow corner cells and the fakeram macros of the RAM wrapper
SYN_PDK_LIB = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS = $(addprefix $(SYN_PDK_LIB)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 \
  fakeram7_64x256 fakeram7_128x64 fakeram7_256x32
SYN_MACRO_LIBS = $(foreach macro,$(SYN_MACROS),$(SYN_PDK_LIB)/$(macro).lib)
SYN_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Arrays up to this size become flops; larger ones are macros from the RAM wrapper
SYN_MEMORY_BITS = 4096

# Endpoints listed in endpoints.txt, latest first, none by default
SYN_ENDPOINTS ?= 0

SYN_UNITS = fe itr sync eq2d sbuf row iti col itc llr regs

# Layout of the reduced build that syn/config.mk selects
PNR_DIR = $(abspath $(SYN_DIR)/pnr)
PNR_RESULTS = $(PNR_DIR)/results/asap7/sol_top/base
PNR_REPORTS = $(PNR_DIR)/reports/asap7/sol_top/base
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR) \
  NUM_CORES=$(SYN_THREADS) PNR_TOOL=$(PNR_EXE) OPENROAD_EXE=$(shell command -v $(PNR_EXE))

# Equivalence against the RTL: the routed netlist of make pnr, or with EQ_UNIT
# one unit synthesized again. An x that the reference reads past the end of an
# array may take any value, because the netlist does.
EQ_UNIT ?=
EQ_BUDGET_S ?= 900
EQ_DIR = $(abspath $(SYN_DIR)/equiv-$(or $(EQ_UNIT),pnr))
EQ_TOP = $(if $(EQ_UNIT),sol_$(EQ_UNIT),sol_top)
EQ_DEFINES = $(if $(EQ_UNIT),$(SYN_CFG_DEFINES),$(addprefix SOL_,$(PNR_BUILD)))
EQ_NETLIST ?= $(PNR_RESULTS)/6_final.v

# Build of syn/config.mk, as KEY=VALUE words
PNR_BUILD = $(patsubst SOL_%,%,$(filter SOL_%,$(shell sed -n 's/^export VERILOG_DEFINES *= *//p' syn/config.mk)))

# Netlist of the reduced build in one top-level test, started from X
GATE_NETLIST ?= $(PNR_DIR)/sol_top.v
GATE_TEST ?= single
GATE_DIR = $(SYN_DIR)/gate
GATE_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))

SYN_EMPTY :=
SYN_SPACE := $(SYN_EMPTY) $(SYN_EMPTY)
SYN_COMMA := ,
syn_yaml_list = $(subst $(SYN_SPACE),$(SYN_COMMA)$(SYN_SPACE),$(foreach item,$(1),'$(item)'))

# syn_run(top, folder, defines)
define syn_run
	@mkdir -p $(2)
	@echo "synth: $(1) $(if $(strip $(3)),($(strip $(3))),(default build))"
	@SYN_TOP=$(1) SYN_OUT=$(2) SYN_DEFINES="$(3)" SYN_THREADS=$(SYN_THREADS) \
	  SYN_LIBS="$(SYN_LIBS)" SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
	  SYN_DONT_USE="$(SYN_DONT_USE)" SYN_MEMORY_BITS=$(SYN_MEMORY_BITS) \
	  SYN_ENDPOINTS=$(SYN_ENDPOINTS) SYN_SDC=syn/sol_top.sdc SYN_FILE_LISTS=rtl/sol.f SYN_STAGES=$(SYN_STAGES) \
	  $(SYNTH) tools/synth.tcl > $(2)/synth.log 2>&1 \
	  || { grep -E "ERROR|FLOW-04" $(2)/synth.log | head -20; echo "synth: $(1) failed, see $(2)/synth.log"; exit 1; }
	@grep -E "FLOW-04[0-2]" $(2)/synth.log | sed 's/^Note: //' || true
	@cat $(2)/summary.txt
endef

.PHONY: synth synth-unit synth-units pnr pnr-synth pnr-slack equiv gate-sim FORCE

FORCE:

# Default full build at the slow corner
synth:
	$(call syn_run,sol_top,$(SYN_DIR)/sol_top,$(SYN_CFG_DEFINES))

# One unit alone, UNIT=name
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT, one of $(SYN_UNITS)"; exit 1; }
	$(call syn_run,sol_$(UNIT),$(SYN_DIR)/$(UNIT),$(SYN_CFG_DEFINES))

synth-unit-%: FORCE
	$(call syn_run,sol_$*,$(SYN_DIR)/$*,$(SYN_CFG_DEFINES))

# Every unit, with one summary table (make -k goes on past a failing unit)
synth-units: $(addprefix synth-unit-,$(SYN_UNITS))
	@echo "synth: summary"
	@cat $(foreach unit,$(SYN_UNITS),$(SYN_DIR)/$(unit)/summary.txt) | tee $(SYN_DIR)/units.txt

# Reduced build through the stock flow at both corners
pnr: pnr-synth
	@echo "pnr: floorplan to final layout"
	$(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc \
	  SYNTH_NETLIST_FILES=$(PNR_DIR)/sol_top.v SOL_TIME_RESET=1 finish
	@echo "pnr: reports in $(PNR_REPORTS)"
	@tail -n 40 $(PNR_REPORTS)/6_finish.rpt 2>/dev/null || true

pnr-synth:
	@mkdir -p $(PNR_DIR)
	@echo "pnr: synthesis of the reduced build"
	@PRESERVE_PATHS=1 $(PNR_FLOW) vars > $(PNR_DIR)/vars.log 2>&1
	@rm -rf $(PNR_RESULTS) $(PNR_REPORTS) && mkdir -p $(PNR_RESULTS) $(PNR_REPORTS)
	@rm -rf $(PNR_DIR)/stages
	@bash -c 'source $(PNR_DIR)/objects/asap7/sol_top/base/vars.sh && \
	  SYNTH_GATESYN_STAGES=$(PNR_DIR)/stages $(SYNTH) --orfs -o $(PNR_DIR)/sol_top.v' > $(PNR_DIR)/synth.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/synth.log; exit 1; }
	@grep -E "FLOW-04[0-2]" $(PNR_DIR)/synth.log | sed 's/^Note: //' || true
	@cp $(PNR_DIR)/sol_top.v $(PNR_RESULTS)/1_2_yosys.v
	@cp $(PNR_RESULTS)/1_synth.sdc $(PNR_RESULTS)/1_2_yosys.sdc

# Worst slack at each corner of one layout stage, PNR_STAGE=3_5_place_dp for example
PNR_STAGE ?= 6_final
PNR_STAGE_SDC = $(notdir $(lastword $(sort $(wildcard $(PNR_RESULTS)/[1-$(firstword $(subst _, ,$(PNR_STAGE)))]_*.sdc))))

pnr-slack:
	@test -f $(PNR_RESULTS)/$(PNR_STAGE).odb || { echo "pnr-slack: no $(PNR_STAGE).odb, run make pnr"; exit 1; }
	@echo "pnr-slack: $(PNR_STAGE) with $(PNR_STAGE_SDC)"
	@cd $(FLOW_HOME) && bash -c 'source $(PNR_DIR)/objects/asap7/sol_top/base/vars.sh && \
	  SOL_STAGE_ODB=$(PNR_STAGE).odb SOL_STAGE_SDC=$(PNR_STAGE_SDC) \
	  $(PNR_EXE) -threads $(SYN_THREADS) -exit $(CURDIR)/syn/corner_slack.tcl' > $(PNR_REPORTS)/$(PNR_STAGE)_corners.log 2>&1 \
	  || { tail -20 $(PNR_REPORTS)/$(PNR_STAGE)_corners.log; exit 1; }
	@grep "^corner_slack:" $(PNR_REPORTS)/$(PNR_STAGE)_corners.log | tee $(PNR_REPORTS)/$(PNR_STAGE)_corners.txt

# Prove the routed netlist, or with EQ_UNIT=name the unit netlist, equal to its RTL
equiv: SYN_STAGES = $(EQ_DIR)/in/stages
equiv:
	@rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in
ifeq ($(EQ_UNIT),)
	@test -f $(EQ_NETLIST) -a -d $(PNR_DIR)/stages \
	  || { echo "equiv: no netlist $(EQ_NETLIST) or no stages, run make pnr"; exit 1; }
	@echo "equiv: $(EQ_NETLIST) of the reduced build ($(PNR_BUILD))"
	@mkdir -p $(EQ_DIR)/in/syn && cp $(EQ_NETLIST) $(EQ_DIR)/in/syn/sol_top.v
	@cp -r $(PNR_DIR)/stages $(EQ_DIR)/in/stages
else
	$(call syn_run,sol_$(EQ_UNIT),$(EQ_DIR)/in/syn,$(SYN_CFG_DEFINES))
endif
	@echo "equiv: reference of $(EQ_TOP)"
	@$(SYNTH) ref --top $(EQ_TOP) $(foreach lib,$(SYN_LIBS) $(SYN_MACRO_LIBS),--lib $(lib)) \
	  $(foreach define,$(EQ_DEFINES),-D $(define)) --findings $(EQ_DIR)/in/ref.findings \
	  -o $(EQ_DIR)/in/ref.v -f rtl/sol.f > $(EQ_DIR)/ref.log 2>&1 || { tail -20 $(EQ_DIR)/ref.log; exit 1; }
	@printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/syn/$(EQ_TOP).v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(EQ_TOP)'" \
	  "verilog_design2_top: '$(EQ_TOP)'" \
	  "liberty_files: [$(call syn_yaml_list,$(SYN_LIBS) $(SYN_MACRO_LIBS))]" \
	  "mode: replace" \
	  "golden_x: $$(grep -qE '^(x|undriven|full_case|parallel_case) ' $(EQ_DIR)/in/ref.findings && echo dont_care || echo free)" \
	  "coarse_cells: true" \
	  "clock: ['clk']" \
	  "hints: ['in/stages']" \
	  "budget_wall_s: $(EQ_BUDGET_S)" \
	  "threads: $(SYN_THREADS)" \
	  "report_json: equiv.json" \
	  "log_file: equiv.log" \
	  > $(EQ_DIR)/job.yaml
	@echo "equiv: proving $(EQ_TOP)"
	cd $(EQ_DIR) && $(EQUIV) --config job.yaml

# Run the netlist of the reduced build through one top-level test from X, with
# every control output checked once reset is released
gate-sim:
	@test -f $(GATE_NETLIST) || { echo "gate-sim: no netlist $(GATE_NETLIST), run make pnr-synth"; exit 1; }
	@test -n "$(GATE_CELLS)" || { echo "gate-sim: no cell models under $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@echo "gate-sim: $(GATE_NETLIST), test $(GATE_TEST), build $(PNR_BUILD)"
	@sed 's/^module sol_top(/module sol_top_netlist(/' $(GATE_NETLIST) > $(GATE_DIR)/sol_top_netlist.v
	@printf '%s\n' -f rtl/sol_sim.f rtl/sol_pkg.sv rtl/sol_itc_pkg.sv $(GATE_CELLS) \
	  $(GATE_DIR)/sol_top_netlist.v syn/gate/sol_top.sv \
	  $(filter dv/%,$(shell grep -v '^-f' dv/tb/tb.f)) > $(GATE_DIR)/tb.f
	SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS) -nospecify" SIM_RANDOM_FLAGS= \
	  $(PYTHON) dv/run_tests.py --tb-list $(GATE_DIR)/tb.f --only $(GATE_TEST) \
	  $(foreach kv,$(PNR_BUILD),--build $(kv)) --build-dir $(GATE_DIR)
