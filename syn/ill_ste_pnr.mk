# Layout of the speckle-tracking engine on ASAP7

# Build and its netlist
# ILL_BUILD (rf or bmode) picks the build, and ILL_NETLIST names the
# synthesized netlist of that build.
ILL_BUILD ?= rf
ILL_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export DESIGN_NAME = ill_ste_$(ILL_BUILD)
export DESIGN_NICKNAME = ill_ste_$(ILL_BUILD)
export SYNTH_NETLIST_FILES = $(ILL_NETLIST)
export SDC_FILE = $(abspath $(ILL_SYN_DIR)ill_ste_pnr.sdc)

# Units kept through layout
# The netlist is read with its modules, so the routed netlist keeps each
# unit of ill_ste_top and each part of the peak unit with the ports of its
# text, and can be proved unit by unit.
export SYNTH_HIERARCHICAL = 1
export OPENROAD_HIERARCHICAL = 1
export PRE_FLOORPLAN_TCL = $(abspath $(ILL_SYN_DIR)ill_ste_pnr_floorplan.tcl)
export PRE_GLOBAL_PLACE_TCL = $(abspath $(ILL_SYN_DIR)ill_ste_pnr_place.tcl)
export POST_GLOBAL_PLACE_TCL = $(abspath $(ILL_SYN_DIR)ill_ste_pnr_place_post.tcl)

# Corners
export CORNER = WC
export CORNERS = WC BC

# Memory macros
ILL_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_64x256 \
  fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(ILL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ILL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Room for the router in front of the macro pins
# Every macro has its pins on a vertical edge, and the register files carry
# a pin on nearly every M4 track of that edge. With rows up to 2 um from the
# edge the router left spacing faults and shorts at those pins, so rows are
# cut 5 um from the left and right of each macro.
export MACRO_ROWS_HALO_X = 5

# Macro pins between the M5 tracks
# The macro placer leaves the x of a macro's pin column to chance, and the
# router could not reach pins that an M5 track runs through. The hook moves
# each placed macro sideways by at most 24 nm to put its pins halfway
# between two M5 tracks.
export POST_MACRO_PLACE_TCL = $(abspath $(ILL_SYN_DIR)ill_ste_pnr_macro_place.tcl)

# No M5 vias just inside the macro pins
# A via on the first M5 track inside a register file's pin edge shorts to
# the macro's own M4 rails. After the supply grid is drawn, the hook blocks
# M5 over the strip from the pins' inner end to 100 nm inside each macro.
export POST_PDN_TCL = $(abspath $(ILL_SYN_DIR)ill_ste_pnr_pdn.tcl)

# Reset timing
# The reset false path of the SDC is removed when the clock tree is built,
# so the reset tree is timed and repaired from then on.
export PRE_CTS_TCL = $(abspath $(ILL_SYN_DIR)ill_ste_pnr_cts.tcl)

# Sign-off figures
export POST_FINAL_REPORT_TCL = $(abspath $(ILL_SYN_DIR)ill_ste_pnr_signoff.tcl)
