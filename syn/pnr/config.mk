# Layout settings for the stock OpenROAD flow, one config for the builds and units

export PLATFORM    = asap7
export DESIGN_NAME ?= gep_onu
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Constrain a whole build as a block and anything else as one unit
ifneq ($(filter gep_olt gep_onu,$(DESIGN_NAME)),)
export SDC_FILE = $(GEP_ROOT)/syn/constraints.sdc
else
export SDC_FILE = $(GEP_ROOT)/syn/unit.sdc
endif

# Macros of the RAM wrappers, one for each model
GEP_MACROS = $(basename $(notdir $(wildcard $(GEP_ROOT)/rtl/macros/*.sv)))
export ADDITIONAL_LEFS = $(foreach m,$(GEP_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(GEP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# The macros have no layout in the kit, only their LEF views
export GDS_ALLOW_EMPTY = fake.*

# Keep cells 2 um clear of each macro, room for the M4 wires that leave its
# pins before they turn up to M5
export MACRO_PLACE_HALO = 2 2

# Keep vias off the macro pins, whose M4 landings would reach the macro's
# own supply rails, by blocking M5 over the pin edge after the power grid
export POST_PDN_TCL = $(GEP_ROOT)/syn/pnr/macro_pins.tcl

# Time the slow and fast corners, with the macros' one library in both
export CORNER  = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the core at twice the macro and cell area, which leaves the rows
# between the macros about a fifth full, in a square 2 um inside the die
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# Spread the cells to half density in those rows, for routing room at the
# macro pins
export PLACE_DENSITY = 0.50

# Pad hold to 20 ps at the fast corner, for the clock skew after routing
export HOLD_SLACK_MARGIN = 20

# Keep 100 ps of setup in hand on gep_host and gep_dsq through the repairs.
# Their hold buffers on input nets (the counter events of gep_host, the read
# request of gep_dsq) otherwise took the last of the setup slack of the paths
# behind them, and the routed wires then missed by 50 ps and 37 ps.
ifneq ($(filter gep_host gep_dsq,$(DESIGN_NAME)),)
export SETUP_SLACK_MARGIN = 100
endif

# Write the final clocks, net counts and slack by corner for the report check
export POST_FINAL_REPORT_TCL = $(GEP_ROOT)/syn/pnr/final_figures.tcl
