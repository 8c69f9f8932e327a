# Layout of blx_ofdm_rx or one of its units in OpenROAD-flow-scripts on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = $(BLX_TOP)
export DESIGN_NICKNAME = $(BLX_RUN)
export SYNTH_NETLIST_FILES = $(BLX_NETLIST)
export VERILOG_FILES = $(BLX_NETLIST)
export SDC_FILE = $(BLX_SDC)

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros of the RAM wrappers
BLX_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram7_128x64 fakeram7_256x32 \
  fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(BLX_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BLX_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO ?= 2 2

# fakeregfile_128x64 draws its supply rails too close to its pins for vias from above, so M5 is
# kept off its pin column (macro_pin_keepout.tcl). The hook touches no other macro.
export BLX_PIN_KEEPOUT_MASTERS = fakeregfile_128x64
export BLX_PIN_KEEPOUT_LAYERS = M5
export BLX_PIN_KEEPOUT_MARGIN = 0.1
export PRE_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))macro_pin_keepout.tcl

# Floorplan and placement. The reset synchronizer's two flops would fill a core of about 1 um,
# narrower than one pitch of the M5 and M6 supply straps (5.4 um), where the power grid cannot be
# built, so that unit takes a core of 10 um square with the same 2 um margin.
ifneq ($(filter unit-rsync-%,$(BLX_RUN)),)
export DIE_AREA = 0 0 14 14
export CORE_AREA = 2 2 12 12
else
export CORE_UTILIZATION ?= 45
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# A unit on its own has thousands of ports (11,897 on the hop sequencer), more than every second
# track of one layer pair can hold around its core. Pins therefore take every track of two pairs.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold is repaired with a margin at both corners, once more after the clock tree with a higher
# buffer cap (hold_repair.tcl)
export HOLD_SLACK_MARGIN ?= 30
export HOLD_BUFFER_PERCENT ?= 100
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))hold_repair.tcl

# Register file: setup repair aims for 100 ps, and hold repair keeps that much setup slack. Its
# interrupt status flops take a 20 ps port path and a 40 % port path into one D pin, and without
# the margin the hold padding there became a 72 ps setup miss after detailed routing.
ifneq ($(filter unit-regs-%,$(BLX_RUN)),)
export SETUP_SLACK_MARGIN = 100
endif

# Per-corner sign-off figures after the final report
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff_report.tcl
