# Layout settings for the stock OpenROAD flow, one config for both builds

export PLATFORM    = asap7
export DESIGN_NAME ?= gep_onu
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE    = $(GEP_ROOT)/syn/constraints.sdc

# Macros of the RAM wrappers, one for each model
GEP_MACROS = $(basename $(notdir $(wildcard $(GEP_ROOT)/rtl/macros/*.sv)))
export ADDITIONAL_LEFS = $(foreach m,$(GEP_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(GEP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 6 6

# Slow and fast corners
export CORNER  = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.50
export HOLD_SLACK_MARGIN = 20
