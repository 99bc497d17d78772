export PLATFORM = asap7
export DESIGN_NAME = lve_top_layout
export DESIGN_NICKNAME = lve

export SDC_FILE = $(DESIGN_DIR)/lve.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
LVE_MACROS = fakeram_256x64 fakeram_256x128 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(LVE_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LVE_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export POST_MACRO_PLACE_TCL = $(DESIGN_DIR)/macro_tracks.tcl
export PRE_GLOBAL_ROUTE_TCL = $(DESIGN_DIR)/macro_pin_strips.tcl

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# REPAIR
# Repairs on estimated wires aim a little past zero, because extraction after
# the router moves slack by some picoseconds either way.
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 5

# RESET
# The reset is buffered only when placement repairs the design, so the steps
# before it time data pins alone.
export PRE_FLOORPLAN_TCL = $(DESIGN_DIR)/reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(DESIGN_DIR)/reset_timed.tcl
export PRE_GLOBAL_PLACE_TCL = $(DESIGN_DIR)/reset_untimed.tcl

# REPORTS
export PRE_CTS_TCL = $(DESIGN_DIR)/hold_kinds.tcl
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/final_figures.tcl
