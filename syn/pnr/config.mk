# =============================================================================
# config.mk : OpenROAD flow settings of one layout unit
# =============================================================================
# The unit is chosen by make variables, which scripts/pnr.sh takes from
# syn/pnr/units.txt: PNR_UNIT, PNR_TOP, PNR_PARAMS (KEY VALUE pairs),
# PNR_MACROS, PNR_UTIL and PNR_FILES (extra sources under syn/pnr).
# A unit laid out as a hard block of another has PNR_HARD set. A unit that
# places hard blocks gets their abstracts in PNR_BLOCK_LEFS, PNR_BLOCK_WC_LIBS,
# PNR_BLOCK_BC_LIBS and PNR_BLOCK_GDS, and their tops and sizes in
# PNR_BLOCK_CELLS.

PNR_ROOT   ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
PNR_UTIL   ?= 40
PNR_MACROS ?=
PNR_FILES  ?=
PNR_HARD   ?=
PNR_BLOCK_LEFS    ?=
PNR_BLOCK_WC_LIBS ?=
PNR_BLOCK_BC_LIBS ?=
PNR_BLOCK_GDS     ?=
PNR_BLOCK_CELLS   ?=

# ------------------------------------------------------------------------------
# Design
# ------------------------------------------------------------------------------
export PLATFORM           = asap7
export DESIGN_NAME        = $(PNR_TOP)
export DESIGN_NICKNAME    = $(PNR_UNIT)
export VERILOG_FILES      = $(addprefix $(PNR_ROOT)/,$(shell cat $(PNR_ROOT)/rtl/apd.f)) \
                            $(PNR_ROOT)/syn/fakeram7_64x256_bb.sv \
                            $(PNR_ROOT)/syn/fakeram7_256x256_bb.sv \
                            $(addprefix $(PNR_ROOT)/syn/pnr/,$(PNR_FILES))
export VERILOG_TOP_PARAMS = $(PNR_PARAMS)
export SDC_FILE           = $(PNR_ROOT)/syn/pnr/constraint.sdc

# ------------------------------------------------------------------------------
# Synthesis
# ------------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Each interpolator table of the timing unit is a constant of 128 rows of at
# most 128 bits, which is mapped to logic rather than refused as a RAM.
export SYNTH_MEMORY_MAX_BITS = 16384

# ------------------------------------------------------------------------------
# Corners and macros
# ------------------------------------------------------------------------------
export CORNER             = WC
export CORNERS            = WC BC
MACRO_LIBS                = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS    = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef) \
                            $(PNR_BLOCK_LEFS)
export ADDITIONAL_LIBS    = $(MACRO_LIBS)
export ADDITIONAL_GDS     = $(PNR_BLOCK_GDS)
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(MACRO_LIBS) $(PNR_BLOCK_WC_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(MACRO_LIBS) $(PNR_BLOCK_BC_LIBS)
# The halo is the platform's own (10 um). At 2 um the macro placer put the
# top edge of a save store macro's PDN blockage on a followpin rail, which the
# PDN could not connect (PDN-0179, unable to repair all channels).
export MACRO_PLACE_HALO   = 10 10
export GDS_ALLOW_EMPTY    = fake.*

# ------------------------------------------------------------------------------
# Hard blocks
# ------------------------------------------------------------------------------
# A hard block keeps its power grid and wires at M5 and below, with its
# power pins on M5, so the unit that places it can route over it on M6 and
# M7 and strap its grid to the block's pins.
ifneq ($(PNR_HARD),)
export PDN_TCL            = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER  = M5
endif
ifneq ($(PNR_BLOCK_LEFS),)
export PDN_TCL            = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
# Synthesis keeps a hard block as a black box rather than as a library cell,
# because its instances carry parameters that a library cell does not have.
export PNR_BLOCK_CELLS
export SYNTH_BLACKBOXES   = $(foreach cell,$(PNR_BLOCK_CELLS),$(firstword $(subst :, ,$(cell))))
export SYNTH_CANONICALIZE_TCL = $(PNR_ROOT)/syn/pnr/hard_blocks.tcl
endif

# ------------------------------------------------------------------------------
# Floorplan and placement
# ------------------------------------------------------------------------------
export CORE_UTILIZATION   = $(PNR_UTIL)
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY      = 0.60

# ------------------------------------------------------------------------------
# Clock tree and repair
# ------------------------------------------------------------------------------
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL       = $(PNR_ROOT)/syn/pnr/cts_repair.tcl

# ------------------------------------------------------------------------------
# Reports
# ------------------------------------------------------------------------------
# The slack per corner is written after global routing and again with the
# unrouted net count after the flow's own final report.
export POST_GLOBAL_ROUTE_TCL = $(PNR_ROOT)/syn/pnr/corners.tcl
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/pnr/corners.tcl
