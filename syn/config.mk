# ============================================================================
# config.mk : OpenROAD flow settings for IHP SG13G2
# ============================================================================

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

export PBD_ROOT        ?= $(abspath $(dir $(DESIGN_CONFIG))/..)
export PLATFORM         = ihp-sg13g2
export DESIGN_NAME     ?= pbd_top
export DESIGN_NICKNAME  = $(DESIGN_NAME)
export WORK_HOME       ?= $(PBD_ROOT)/build/pnr/$(DESIGN_NAME)

# The whole file list is read for any top, and slang elaborates only the
# hierarchy below DESIGN_NAME, so a unit can be laid out alone.
export VERILOG_FILES        := $(shell PBD_ROOT=$(PBD_ROOT) $(PBD_ROOT)/syn/flist.sh $(PBD_ROOT)/rtl/pbd_top.f)
export VERILOG_INCLUDE_DIRS := $(PBD_ROOT)/rtl/common
export SDC_FILE             := $(PBD_ROOT)/syn/pbd.sdc

# A unit laid out at reduced size reads its sources with the defines that
# blocks.mk lists for it
include $(PBD_ROOT)/syn/blocks.mk
ifneq ($(PBD_DEFINES_$(DESIGN_NAME)),)
export VERILOG_DEFINES = $(addprefix -D ,$(PBD_DEFINES_$(DESIGN_NAME)))
endif

# A part's port bounds (syn/ports/<part>.tcl), read by syn/pbd.sdc in every
# stage of the flow. A part without a file keeps the default bounds.
export PBD_PORT_FILE = $(wildcard $(PBD_ROOT)/syn/ports/$(DESIGN_NAME).tcl)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND    = slang
export SYNTH_ARGS            = -noabc
export SYNTH_MEMORY_MAX_BITS = 4096

# ----------------------------------------------------------------------------
# Corners and timing repair
# ----------------------------------------------------------------------------

export CORNERS                = slow fast
export HOLD_SLACK_MARGIN      = 0.2

# Output ports get 0.3 ns more hold margin in the repair after global route,
# because routed parasitics took 0.21 ns off the fast-corner hold slack of a
# pbd_ctrl output. A margin of 0.4 on every path instead made CTS pad over
# 3,000 register paths and stop at the buffer limit. The hooks put the port
# constraints back before the stage writes its SDC.
export PBD_OUTPUT_HOLD_MARGIN = 0.0

# SRAM address and data inputs get 0.3 ns more hold margin in the same
# repair, because routing took up to 0.28 ns off their hold slack in
# pbd_ingest. The hooks add it as hold uncertainty on the macro clock pins
# and take it off again.
export PBD_MACRO_HOLD_MARGIN  = 0.3
export PRE_GLOBAL_ROUTE_TCL   = $(PBD_ROOT)/syn/grt_hold_pre.tcl
export POST_GLOBAL_ROUTE_TCL  = $(PBD_ROOT)/syn/grt_hold_post.tcl
export TNS_END_PERCENT        = 100

# The port bounds of pbd.sdc assume a clock insertion delay of at least
# insertion_fast at the fast corner. grt_clock_delay.tcl, run from the
# global-route hook, puts up to this many delay cells at the root of the
# tree to reach it.
export PBD_CLOCK_DELAY_MAX_CELLS = 8

# Timing is repaired again after global route, on the routed parasitics
export SKIP_INCREMENTAL_REPAIR = 0

# Timing repair at floorplan sees the high-fanout nets still unbuffered and
# took over 10 minutes on pbd_plan for no gain, so the synthesis buffers are
# removed instead and repair starts after placement.
export REMOVE_ABC_BUFFERS = 1

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

# The power ring needs a core of at least 100 um and 20 um between core and
# die edge. Utilization counts the macros, so pbd_ingest gets a fixed die in
# which its two 8,192-word banks (1,520 by 618 um each) sit one above the
# other with their pins facing each other.
ifeq ($(DESIGN_NAME),pbd_ingest)
export DIE_AREA            = 0 0 1900 1900
export CORE_AREA           = 20 20 1880 1880
export MACRO_PLACEMENT_TCL = $(PBD_ROOT)/syn/ingest_macros.tcl
else ifeq ($(DESIGN_NAME),pbd_rrec)
# The four cursors take 1.61 mm2 of the 2.11 mm2 that 40% utilization
# counts, so the die sized that way (2,340 um) left the logic at 18% density,
# and its clock tree reached the flops up to 1.46 ns after the edge at the
# fast corner even without balancing. The die is fixed instead, for about
# 45% density in the cross and band that rrec_macros.tcl leaves around the
# cursors. A band of 120 um instead of 40 um drew the logic apart and left
# 1.2 ns more setup violation after CTS.
export DIE_AREA              = 0 0 1740 1740
export CORE_AREA             = 20 20 1720 1720
export MACRO_PLACEMENT_TCL   = $(PBD_ROOT)/syn/rrec_macros.tcl
export PBD_RREC_MACRO_MARGIN = 40
export IO_CONSTRAINTS        = $(PBD_ROOT)/syn/rrec_pins.tcl
else ifeq ($(DESIGN_NAME),pbd_llr_buffer)
# The macro placer found no tiling for the 36 macros of pbd_llr_buffer (703
# by 75 um each) on the die of 40% utilization. Its die holds instead the
# three columns of llr_buffer_macros.tcl, 2,348 by 1,833 um with channels of
# 175 um between the pairs. Its pins stay off the top and bottom edges (see
# below), so the die is tall enough for one pin in four tracks on the sides.
export DIE_AREA            = 0 0 2550 2228
export CORE_AREA           = 20 20 2530 2208
export MACRO_PLACEMENT_TCL = $(PBD_ROOT)/syn/llr_buffer_macros.tcl
else ifeq ($(DESIGN_NAME),pbd_detect)
# The eleven lanes take 2.16 mm2, and the macro placer packed them against
# the edges with the ports behind them. They stand instead in the ring of
# detect_macros.tcl, with channels of about 175 um and an open centre of
# 1.5 mm, and detect_pins.tcl keeps the ports off the edges behind them.
export DIE_AREA             = 0 0 2589 2589
export CORE_AREA            = 20 20 2569 2569
export MACRO_PLACEMENT_TCL  = $(PBD_ROOT)/syn/detect_macros.tcl
export PRE_IO_PLACEMENT_TCL = $(PBD_ROOT)/syn/detect_pins.tcl
export PBD_DETECT_LANE_BAND = 80
export PBD_DETECT_PIN_CLEAR = 20
else ifeq ($(DESIGN_NAME),pbd_ldpc)
# The reduced pbd_ldpc does not route at 40%, so its die is larger
export CORE_UTILIZATION ?= 28
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 20
else
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 20
endif
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 40 40

# Pins on Metal2 and Metal3, one pin in four tracks along the die edge at
# most. floorplan.tcl grows the die of a unit whose pins need more edge
# than its cell area gives.
export IO_PLACER_H       = Metal3
export IO_PLACER_V       = Metal2
export PBD_PIN_LAYERS    = $(IO_PLACER_H) $(IO_PLACER_V)
export PBD_PIN_TRACKS    = 4
export PLACE_PINS_ARGS   = -min_distance 2 -min_distance_in_tracks
export PRE_FLOORPLAN_TCL = $(PBD_ROOT)/syn/floorplan.tcl

# Only the end channels of the pbd_llr_buffer array reach the top and bottom
# edges, and a pin there that serves an inner channel has to go round the
# macro columns, a detour that the global router often does not find. Its
# pins are therefore placed on the left and right edges, which every
# channel reaches.
ifeq ($(DESIGN_NAME),pbd_llr_buffer)
export PLACE_PINS_ARGS  += -exclude top:* -exclude bottom:*
endif

# In pbd_estim_points the global router stopped with GRT-0183 (heap
# underflow during 3D maze routing) in its reroute after the antenna repair
# that follows global routing, with no overflow. That part leaves its
# antennas to the repair after detailed routing.
ifeq ($(DESIGN_NAME),pbd_estim_points)
export MAX_REPAIR_ANTENNAS_ITER_GRT =
endif

# Every unit laid out so far missed setup after global route with wire-length
# driven placement, so placement is timing driven for all of them.
export GPL_TIMING_DRIVEN = 1

# Decap cells break rule M1.b in the kit's DRC deck, so rows are filled with
# plain fill cells only.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# Threads of every OpenROAD step, the detailed router included
export NUM_CORES ?= 4

# The platform's global-route script reduces the capacity of every routing
# layer by only 5%, so the global router packs Metal2 and Metal3 and the
# detailed router then shorts there (pbd_ctrl: 23,076 violations after the
# first iteration, 1,214 mm on Metal2/Metal3 against 67 mm on Metal4/Metal5).
# The flow's default of 50% spreads wire onto Metal4 and Metal5 and brought
# pbd_ctrl to zero violations in six iterations instead of eight.
export FASTROUTE_TCL            =
export ROUTING_LAYER_ADJUSTMENT = 0.5

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

# Per-corner slack, cell count and unrouted nets for pnr_check.sh
export POST_FINAL_REPORT_TCL = $(PBD_ROOT)/syn/pnr_report.tcl

# ----------------------------------------------------------------------------
# SRAM macros
# ----------------------------------------------------------------------------

# Every macro the RAM wrappers can pick, with its views at the three corners.
# Only the units and parts holding RAMs above the flop limit read them. The
# store of pbd_estim lies in its part pbd_estim_points.
SRAM_UNITS  = pbd_ingest pbd_llr_store pbd_llr_buffer pbd_ldpc pbd_estim pbd_estim_points
SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_8192x32_c4 \
              RM_IHPSG13_1P_4096x16_c3_bm_bist \
              RM_IHPSG13_1P_2048x64_c2_bm_bist \
              RM_IHPSG13_1P_1024x64_c2_bm_bist \
              RM_IHPSG13_1P_1024x32_c2_bm_bist \
              RM_IHPSG13_2P_64x32_c2 \
              RM_IHPSG13_2P_256x32_c2_bm_bist \
              RM_IHPSG13_2P_512x32_c2_bm_bist \
              RM_IHPSG13_2P_1024x32_c2_bm_bist

ifneq ($(filter $(DESIGN_NAME),$(SRAM_UNITS)),)
export ADDITIONAL_LEFS      += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
endif

# The macro grid joins VDD!, VDDARRAY! and VSS! to the core grid
export PDN_TCL = $(PBD_ROOT)/syn/pdn.tcl

# ----------------------------------------------------------------------------
# Units laid out in parts
# ----------------------------------------------------------------------------

# A unit past about 40,000 cells after buffer removal is laid out in parts.
# The sub-modules that blocks.mk lists for it are laid out first, each as a
# design of its own from this file and pbd.sdc in a work folder beside the
# unit's, up to the flow's generate_abstract target. The unit then reads
# their abstracts as macros. The flow's own BLOCKS variable is not used,
# because its rule finds each block by the folder layout of the flow's
# designs/ tree and waits for a typical-corner Liberty model, which
# generate_abstract does not write when CORNERS is set.

PBD_BLOCKS      = $(PBD_BLOCKS_$(DESIGN_NAME))
PBD_BLOCK_HOME  = $(abspath $(WORK_HOME)/..)

ifneq ($(PBD_BLOCKS),)
pbd_block_view = $(PBD_BLOCK_HOME)/$(1)/results/$(PLATFORM)/$(1)/base/$(1)$(2)

# Synthesis reads the typical corner, and slang treats a module as a black
# box only when ADDITIONAL_LIBS is set, so both take the slow model.
export ADDITIONAL_LEFS      += $(foreach block,$(PBD_BLOCKS),$(call pbd_block_view,$(block),.lef))
export ADDITIONAL_GDS       += $(foreach block,$(PBD_BLOCKS),$(PBD_BLOCK_HOME)/$(block)/results/$(PLATFORM)/$(block)/base/6_final.gds)
export ADDITIONAL_SLOW_LIBS += $(foreach block,$(PBD_BLOCKS),$(call pbd_block_view,$(block),_slow.lib))
export ADDITIONAL_FAST_LIBS += $(foreach block,$(PBD_BLOCKS),$(call pbd_block_view,$(block),_fast.lib))
export ADDITIONAL_TYP_LIBS  += $(foreach block,$(PBD_BLOCKS),$(call pbd_block_view,$(block),_slow.lib))
export ADDITIONAL_LIBS      += $(foreach block,$(PBD_BLOCKS),$(call pbd_block_view,$(block),_slow.lib))
export PBD_BLOCK_CELLS       = $(PBD_BLOCKS)

# yosys-slang puts every localparam of a black-boxed module on its instance,
# and hierarchy then refuses the Liberty cell, which has none. The unit
# therefore reads the routed netlist of each sub-module in place of its
# source, and slang keeps only the ports of that netlist.
export VERILOG_FILES := $(filter-out $(foreach block,$(PBD_BLOCKS),%/$(block).sv),$(VERILOG_FILES)) \
                        $(foreach block,$(PBD_BLOCKS),$(PBD_BLOCK_HOME)/$(block)/results/$(PLATFORM)/$(block)/base/6_final.v)
endif

# CTS normally balances the register tree of a unit against the clock tree
# delay in the timing models of its parts. It takes the slow model of the
# cursors (1.46 to 1.52 ns), and on the earlier die the flops of pbd_rrec
# were then clocked 1.48 to 1.77 ns after the edge at the fast corner,
# against inputs that may change from 0.59 ns. The hold repair stopped at its
# buffer limit. The cursors
# are timed through their models either way, so their clock pins are taken
# as plain sinks of one tree.
ifeq ($(DESIGN_NAME),pbd_rrec)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_insertion_delay
endif

# A sub-module laid out for its unit has its grid pins on TopMetal1 and no
# ring, so that the unit's TopMetal2 straps can run across it.
ifneq ($(filter $(DESIGN_NAME),$(PBD_BLOCK_NAMES)),)
export PBD_PDN_BLOCK = 1
endif
