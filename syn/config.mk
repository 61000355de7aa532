# Bushbaby-L1D flow configuration

SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

# Top module, overridden for single-unit trials (SYN_TOP=bb_arrays)
SYN_TOP ?= bb_l1d

# Design and work folders
export PLATFORM         = ihp-sg13g2
export DESIGN_NAME      = $(SYN_TOP)
export DESIGN_NICKNAME  = $(SYN_TOP)
export WORK_HOME       ?= $(REPO_DIR)/build/syn
export FLOW_VARIANT    ?= base

# Sources and SRAM macros of the L1D, or of the home node and its units
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
ifneq ($(filter bb_home%,$(SYN_TOP)),)
RTL_LIST    := $(REPO_DIR)/rtl/bb_home.f
SRAM_MACROS := RM_IHPSG13_2P_512x32_c2_bm_bist
else
RTL_LIST    := $(REPO_DIR)/rtl/bb_l1d.f
SRAM_MACROS := RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_256x32_c2_bm_bist RM_IHPSG13_2P_64x32_c2
endif

export VERILOG_FILES      = $(foreach file,$(shell sed -e 's://.*::' -e 's:#.*::' $(RTL_LIST)),$(REPO_DIR)/$(file))
export VERILOG_DEFINES    = -D SYNTHESIS
export SDC_FILE           = $(SYN_DIR)/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# SRAM macros
export ADDITIONAL_LEFS      = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS       = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)

# List the macro Liberty once more so the slang frontend keeps the macros as black boxes.
export ADDITIONAL_LIBS      = $(ADDITIONAL_TYP_LIBS)

# Timing corners
export CORNERS = slow fast

# The flow reports the worst slack over all corners only, so a hook in its final report, which
# times the design on the parasitics extracted from the routed wires, adds the worst slack of each.
# The hook also gives the worst slack from rst_ni through the output gates of the L1D.
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/corner_slack.tcl

# Floorplans of the block and of each unit laid out alone, die and core corners in um
# A unit's core is sized so that its synthesized cells fill about a third of it.
FLOORPLAN_bb_l1d           = 0 0 3200 2600    20 20 3180 2580
FLOORPLAN_bb_lsu           = 0 0 900 900      20 20 880 880
FLOORPLAN_bb_arrays        = 0 0 1940 1440    20 20 1920 1420
FLOORPLAN_bb_mshr_file     = 0 0 1500 1500    20 20 1480 1480
FLOORPLAN_bb_victim_buffer = 0 0 860 860      20 20 840 840
FLOORPLAN_bb_snoop_ctrl    = 0 0 1000 500     20 20 980 480
FLOORPLAN_bb_fabric_port   = 0 0 340 340      20 20 320 320
FLOORPLAN_bb_power_ctrl    = 0 0 440 440      20 20 420 420
FLOORPLAN_bb_store_buffer  = 0 0 600 600      20 20 580 580
FLOORPLAN_bb_home          = 0 0 3800 3800    20 20 3780 3780
FLOORPLAN_bb_home_dir      = 0 0 1560 1780    20 20 1540 1760
FLOORPLAN_bb_reset_sync    = 0 0 140 140      20 20 120 120

# Floorplan
# A unit without a floorplan above gets a square core that its synthesized cells fill to a third.
ifneq ($(FLOORPLAN_$(SYN_TOP)),)
export DIE_AREA          ?= $(wordlist 1,4,$(FLOORPLAN_$(SYN_TOP)))
export CORE_AREA         ?= $(wordlist 5,8,$(FLOORPLAN_$(SYN_TOP)))
else
export CORE_UTILIZATION  ?= 33
export CORE_MARGIN       ?= 20
endif
export MACRO_PLACE_HALO   = 20 20
export PDN_TCL            = $(SYN_DIR)/pdn.tcl
export PLACE_DENSITY     ?= 0.60

# Floorplan of the whole block
# The macros are placed by hand, so the pins go on the left and right edges, clear of the macro
# rows along the top and bottom edges and of the fill buffers at the left edge. The low density
# spreads the logic evenly, because only Metal2 to Metal5 carry signals.
ifeq ($(SYN_TOP),bb_l1d)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl
export PLACE_DENSITY       = 0.35
export PLACE_PINS_ARGS     = -exclude top:* -exclude bottom:* \
                             -exclude left:0-450 -exclude left:1180-1420 -exclude left:2150-2600 \
                             -exclude right:0-450 -exclude right:2150-2600
endif

# Floorplan of the home node and its units
# The buffers of ABC are removed at the floorplan without the timing repair there, because the reset
# and enable nets are not yet buffered at that point and about half of the endpoints fail.
ifneq ($(filter bb_home%,$(SYN_TOP)),)
export REMOVE_ABC_BUFFERS  = 1
endif

# The eight snoop-filter macros sit in a row along the top edge with their pins down and in a row
# along the bottom edge with their pins up, so the pins go on the left and right edges.
ifeq ($(SYN_TOP),bb_home)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place_home.tcl
export PLACE_DENSITY       = 0.35
export PLACE_PINS_ARGS     = -exclude top:* -exclude bottom:*
endif

# Floorplan of the snoop filter laid out alone
# The macros sit in four rows that face each other in pairs across two channels, so the pins go on
# the left and right edges beside the channels. The macro placer stacked them pin edge to back and
# global routing could not reach the walled pins.
ifeq ($(SYN_TOP),bb_home_dir)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place_dir.tcl
export PLACE_PINS_ARGS     = -exclude top:* -exclude bottom:* \
                             -exclude left:0-270 -exclude left:650-1130 -exclude left:1510-1780 \
                             -exclude right:0-270 -exclude right:650-1130 -exclude right:1510-1780
endif

# Fill with filler cells alone, because the decap cells break rule M1.b of the IHP deck.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2 sg13g2_fill_4 sg13g2_fill_8

# Electrical repair
# Repair slew and capacitance 20% inside the Liberty limits, because the repair runs on estimated
# parasitics and the routed wires come out longer. The macro inputs allow 0.60 ns of slew at the slow corner.
export SLEW_MARGIN = 20
export CAP_MARGIN  = 20

# Clock tree
# Give each leaf buffer at most 8 sinks, the maximum fanout of the standard-cell Liberty.
export CTS_CLUSTER_SIZE = 8

# Timing repair
# Hold is repaired to 0.2 ns above zero because the repair runs on estimated parasitics, which
# differ from the routed ones most on the short paths that decide hold. The L1D and the snoop
# filter take 0.3 ns, because on the extracted wires the clock can reach the flops 0.2 ns sooner
# than estimated. The other home units keep 0.2 ns. At 0.3 ns the hold repair of the cache port,
# the eviction queues, the registers and the I/O port needs more buffers than the repair may
# insert, because nearly every flop of theirs is fed from an input.
ifneq ($(filter bb_l1d bb_home_dir,$(SYN_TOP)),)
export HOLD_SLACK_MARGIN  = 0.3
else
export HOLD_SLACK_MARGIN  = 0.2
endif
export TNS_END_PERCENT    = 100
