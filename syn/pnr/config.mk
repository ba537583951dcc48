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
# Units with thousands of ports get dies sized for the pins rather than the cells, and the pins may sit
# on every track of their layers. The energy sums, the cluster finder and the feature builder each have
# about 15,000 ports (some 220 um a side). The full model store and tree engine have about 64,800, which
# need a perimeter of some 3,100 um at one pin a track, and the reduced-size stand-ins about 16,300.
ifeq ($(DESIGN_NAME),mzg_link_rx)
  export CORE_UTILIZATION = 15
endif
# The aligner's 6,442 ports need a perimeter of about 620 um at every second track, and its
# cells give about 570 um at 45%.
ifeq ($(DESIGN_NAME),mzg_aligner)
  export CORE_UTILIZATION = 35
endif
ifneq ($(filter $(DESIGN_NAME),mzg_energy_sums mzg_feature),)
  export CORE_UTILIZATION = 22
endif
# The cluster finder's grid leaves from registers that also feed the local maxima, and the smaller
# die shortens the clock tree in front of them (about 490 ps of latency at 22%).
ifeq ($(DESIGN_NAME),mzg_cluster)
  export CORE_UTILIZATION = 35
endif
# The jet finder takes the same cluster event as the energy sums (about 15,000 ports) but holds
# some 25,700 um2 of cells, so 30% gives a die of about 290 um a side, near the energy sums'.
ifeq ($(DESIGN_NAME),mzg_jet_finder)
  export CORE_UTILIZATION = 30
endif
# The full tree engine's pins go on M4 and M6 at the sides and on M5 and M7
# at the top and bottom, so every edge offers 36 places per um and takes a quarter of the pins. Global
# routing overflows near an edge that carries 45 pins per um, and only just at 36, so a die of 560 um
# (29 pins per um, 79% of the places) is about as small as the pins allow. Its cells fill about an
# eighth of the core. Nearly every input drives one gate, so only the outputs get port buffers, which
# would otherwise crowd the band of logic along the edges.
ifeq ($(DESIGN_NAME),mzg_tree_engine)
  export CORE_UTILIZATION  =
  export DIE_AREA          = 0 0 560 560
  export CORE_AREA         = 2 2 558 558
  export IO_PLACER_H       = M4 M6
  export IO_PLACER_V       = M5 M7
  export BUFFER_PORTS_ARGS = -outputs
endif
ifeq ($(DESIGN_NAME),mzg_tree_engine_reduced)
  export CORE_UTILIZATION =
  export DIE_AREA  = 0 0 300 300
  export CORE_AREA = 2 2 298 298
endif
# The triplicated reduced store synthesizes to about 337,000 cells in 43,400 um2, half of the
# 300 um die that the single copy had. On a 400 um die with four stripes a copy filled to 60%,
# global routing was still about 150,000 tracks short after 15 rounds, so the die is 450 um
# (about 22%) and the stripes are narrower, more of them and less full (COPY_REGION_FILL below).
ifeq ($(DESIGN_NAME),mzg_model_store_reduced)
  export CORE_UTILIZATION =
  export DIE_AREA  = 0 0 450 450
  export CORE_AREA = 2 2 448 448
endif
# The register file is among these: its 1,586 ports need two more pin places than every second
# track of its die offers.
ifneq ($(filter $(DESIGN_NAME),mzg_link_rx mzg_energy_sums mzg_cluster mzg_feature mzg_model_store \
                                mzg_tree_engine mzg_model_store_reduced mzg_tree_engine_reduced mzg_regfile \
                                mzg_jet_finder),)
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# RESET SYNCHRONIZER
# Its five cells at 45% give a die of 5.4 um, too narrow for the M6 power straps.
ifeq ($(DESIGN_NAME),mzg_reset_sync)
  export CORE_UTILIZATION =
  export DIE_AREA  = 0 0 20 20
  export CORE_AREA = 2 2 18 18
endif

# MONITORING BLOCK
# The eleven slot memories (fakeram7_2048x39, 20.3 by 166.6 um, pins on one long edge) sit in
# a row along the top of the die, placed by mzg_monitor_macros.tcl. The cells take the 56 um
# below them and the channels between the pairs. The die is one pair pitch (61.2 um) wider
# than for ten memories, which leaves 20 um of rows to the right of slot 10. The 3,682 ports
# go on the left, right and bottom edges, because the top edge lies over the memories.
ifeq ($(DESIGN_NAME),mzg_monitor)
  export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
  export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
  export CORE_UTILIZATION    =
  export DIE_AREA            = 0 0 372 231
  export CORE_AREA           = 2 2 370 229
  export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))mzg_monitor_macros.tcl
  export PLACE_PINS_ARGS     = -exclude top:* -min_distance 1 -min_distance_in_tracks
endif

# The full model store takes the tree engine's pin layers. Its 64,630 pins took 79% of the
# 81,428 places of a 560 um die, where a 350 um die with pins on M3 to M7 took 92% and
# overflowed in global routing within 20 um of the edges. Triplicated, its cells come to about
# four times the reduced stand-in's (some 190,000 um2), so the die is 800 um, about 30%, with
# room for eight stripes a copy. Nearly every port is a model output driven by its vote gate,
# so only the inputs get port buffers.
ifeq ($(DESIGN_NAME),mzg_model_store)
  export CORE_UTILIZATION  =
  export DIE_AREA          = 0 0 800 800
  export CORE_AREA         = 2 2 798 798
  export IO_PLACER_H       = M4 M6
  export IO_PLACER_V       = M5 M7
  export BUFFER_PORTS_ARGS = -inputs
endif

# COPY REGIONS
# The three copy arrays of a model store sit in fence regions of their own, made after the
# floorplan by copy_regions.tcl: COPY_STRIPES full-height stripes a copy, interleaved 0, 1, 2 across
# the core, with the vote and the rest of the store in the gaps. COPY_PITCH_UM is the least gap and
# so the least distance between two copies of one bit, which the corner report measures and the
# summary fails below. The pitch assumes that one particle upsets cells within a few micrometres
# of its track (about ten rows of 0.27 um), and 10 um keeps the copies of a bit well clear of
# that. A wider pitch lengthens the vote's wires, which lie on the store's output paths.
# COPY_REGION_FILL is the share of a stripe that its copy's flops fill.
ifneq ($(filter $(DESIGN_NAME),mzg_model_store mzg_model_store_reduced),)
  export POST_FLOORPLAN_TCL = $(dir $(DESIGN_CONFIG))copy_regions.tcl
  export COPY_PITCH_UM      = 10
  export COPY_STRIPES       = 8
  export COPY_REGION_FILL   = 0.3
  export COPY_SCOPE         = g_copy
  export COPY_INSTANCE      = u_copy
  # Every store output is the vote of three copy flops, so the clock's insertion delay at those
  # flops counts in full against the output rule. With the default clusters the reduced store's
  # 51,255 flops got an 11-level tree, about 515 ps of latency, and its latest output came at
  # 871 ps. Clusters of up to 64 sinks within 100 um take two levels off, and useful skew lets
  # the tree clock the copy flops early where their outputs need it.
  export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -sink_clustering_size 64 \
                    -sink_clustering_max_diameter 100 -useful_skew 10%
endif
