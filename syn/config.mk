# Solingen-TDMR layout configuration (ASAP7)

export PLATFORM = asap7
export DESIGN_NAME = sol_top
export DESIGN_NICKNAME = sol_top

# Sources in the reduced build that goes through layout
export VERILOG_FILES = $(shell cat rtl/sol.f)
export VERILOG_DEFINES = -D SOL_TRACKS=2 -D SOL_READERS=2 -D SOL_ISI_MEM=2 -D SOL_WINDOWS=2
export SDC_FILE = syn/sol_top.sdc

# Slow and fast corners, with the macros in both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# fakeram macros that the RAM wrapper can pick
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
  $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
  $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
  $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
  $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Keep rows 8 um clear of the macros' sides. This empties every channel under
# 16 um wide between macros, whose cells could reach their pins only above the
# macros' metal 4 blockage, and such a pocket left the router with shorts.
export MACRO_ROWS_HALO_X = 8

# Route signals up to metal 8. The macros block metal 2 and 4, so metal 6 was
# the only horizontal layer over them, and the wires from a row of macros at
# the die edge to its logic past the next macro overflowed it.
export MAX_ROUTING_LAYER = M8

# The row lane state-metric banks are flop arrays of up to 13,312 bits
export SYNTH_MEMORY_MAX_BITS = 16384

# Repair hold with 70 ps to spare. The repair closes hold on estimated wires,
# and routed wires and the clock skew between them took up to 43 ps of it at
# the fast corner.
export HOLD_SLACK_MARGIN = 70

# Buffer for slew with 30 % of the limit in hand. Routed wires raised the
# slew of repair buffers past the estimate on global routes, which had left
# 15 pins over the limit where the routed layout had 120 (worst 431 ps).
export SLEW_MARGIN = 30

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
