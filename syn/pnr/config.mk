# The unit is named on the command line (DESIGN_NAME=mzg_sorter), so this file serves the top and every unit.
export PLATFORM    = asap7
export DESIGN_NAME ?= mzg_top

export VERILOG_FILES = $(addprefix $(dir $(DESIGN_CONFIG))../../,$(shell cat $(dir $(DESIGN_CONFIG))../../rtl/mzg.f))
export SDC_FILE      = $(dir $(DESIGN_CONFIG))../mzg.sdc

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION  ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     ?= 0.55
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

# TIMING REPAIR
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 10

# WIDE UNITS
# The link receiver and the energy sums each have about 14,800 ports, so their dies are sized for the pins
# rather than the cells (some 220 um a side), and the pins may sit on every track of their layers.
ifeq ($(DESIGN_NAME),mzg_link_rx)
  export CORE_UTILIZATION = 15
endif
ifeq ($(DESIGN_NAME),mzg_energy_sums)
  export CORE_UTILIZATION = 22
endif
ifneq ($(filter $(DESIGN_NAME),mzg_link_rx mzg_energy_sums),)
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
