# =============================================================================
# config.mk : layout settings for one unit in ASAP7
# =============================================================================

# KKP_ROOT (the repository), KKP_UNIT_TOP (the unit's top module),
# KKP_NETLIST (its synthesized netlist) and KKP_PARTS (modules kept whole) are
# given by the make rule.

export PLATFORM            = asap7
export DESIGN_NAME         = $(KKP_UNIT_TOP)
export DESIGN_NICKNAME     = $(KKP_UNIT_TOP)

export VERILOG_FILES       = $(KKP_NETLIST)
export SYNTH_NETLIST_FILES = $(KKP_NETLIST)
export SDC_FILE            = $(KKP_ROOT)/syn/kkp.sdc

# Port budget of the constraints, unit unless the make rule gives another
export KKP_PORTS          ?= unit

# -----------------------------------------------------------------------------
# Libraries and corners
# -----------------------------------------------------------------------------
# Memory macros behind the RAM wrappers
KKP_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_128x64 \
             fakeram7_256x32 fakeram7_256x34 fakeram7_64x256 fakeram7_256x256 \
             fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS     = $(foreach m,$(KKP_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(KKP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export ASAP7_USE_VT        = RVT SLVT
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(KKP_BLOCK_WC_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(KKP_BLOCK_BC_LIBS)

# A block of a unit laid out by blocks (KKP_BLOCK=1) is routed up to M6. The
# platform's grid gives it M6 straps as supply pins, and the unit's top runs
# its M7 straps and wires over the block.
ifeq ($(KKP_BLOCK),1)
export MAX_ROUTING_LAYER   = M6
endif

# The top of a unit laid out by blocks: KKP_BLOCK_DIRS are the result folders
# of its blocks and KKP_BLOCK_NAMES their modules, each written as an outline
# with pins (MODULE.lef), a timing model per corner (MODULE_WC.lib,
# MODULE_BC.lib) and its GDS. Its grid joins their M6 pins from M7.
ifneq ($(strip $(KKP_BLOCK_DIRS)),)
export KKP_BLOCK_NAMES
kkp_block_files            = $(join $(addsuffix /,$(KKP_BLOCK_DIRS)),$(addsuffix $(1),$(KKP_BLOCK_NAMES)))
export PDN_TCL             = $(KKP_ROOT)/syn/kkp_pdn_blocks.tcl
export ADDITIONAL_LEFS    += $(call kkp_block_files,.lef)
export ADDITIONAL_GDS     += $(addsuffix /6_final.gds,$(KKP_BLOCK_DIRS))
KKP_BLOCK_WC_LIBS          = $(call kkp_block_files,_WC.lib)
KKP_BLOCK_BC_LIBS          = $(call kkp_block_files,_BC.lib)
# The libraries of the platform's corner (WC) name the blocks too
export LIB_FILES          += $(KKP_BLOCK_WC_LIBS)
endif

# A unit proved by parts keeps the modules named in KKP_PARTS as modules of
# the design through every step, so that the routed netlist has them too.
ifneq ($(strip $(KKP_PARTS)),)
export OPENROAD_HIERARCHICAL = 1
endif

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION    = 50
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.60
# With a halo of 2 um, the register-file macros of wr were placed in pairs with
# their pin edges facing across a 4.9 um channel, and the router left 1,149 M4
# spacing violations at the pins. The halo is 4 um on each side.
export MACRO_PLACE_HALO    = 4 4
export GDS_ALLOW_EMPTY     = fake.*

# Pins on every track of the edge layers, because itd has 5,100 ports, more
# than a core of its size offers on every second track
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks

# Hold repair after the clock tree where the flow's own repair stops short
export POST_CTS_TCL        = $(KKP_ROOT)/syn/kkp_hold.tcl

# The sector buffer's wider floorplan with the averaging store loses up to
# 24 ps of hold slack from global route to the routed parasitics, so its hold
# repair keeps a margin (ps).
ifeq ($(KKP_UNIT_TOP),kkp_sbuf)
export HOLD_SLACK_MARGIN   = 50
endif

# Asynchronous pins untimed during the floorplan repair only
export PRE_FLOORPLAN_TCL   = $(KKP_ROOT)/syn/kkp_floorplan_pre.tcl
export POST_FLOORPLAN_TCL  = $(KKP_ROOT)/syn/kkp_floorplan_post.tcl

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
# Worst slack per corner, cells, area and unrouted nets after the final report
export POST_FINAL_REPORT_TCL = $(KKP_ROOT)/syn/kkp_signoff.tcl
