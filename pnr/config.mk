# -----------------------------------------------------------------------------
# config.mk
# Layout settings of one encoder unit
# -----------------------------------------------------------------------------

PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PNR_TOP := $(abspath $(PNR_DIR)/..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

# The unit and its synthesized netlist come from the make target
PNR_UNIT    ?= ctrl
PNR_NETLIST ?= $(PNR_TOP)/build/syn/$(PNR_UNIT)/pav_$(PNR_UNIT).v

export PLATFORM            = ihp-sg13g2
export DESIGN_NAME         = pav_$(PNR_UNIT)
export DESIGN_NICKNAME     = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_TOP)/syn/pav.sdc

# -----------------------------------------------------------------------------
# SRAM macros
# -----------------------------------------------------------------------------

# Every macro that the netlist instantiates, with its views from the PDK
PNR_SRAM   := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
PNR_MACROS := $(sort $(shell grep -o "RM_IHPSG13_[0-9A-Za-z_]*" $(PNR_NETLIST) 2> /dev/null))

export ADDITIONAL_LEFS      = $(foreach macro,$(PNR_MACROS),$(PNR_SRAM)/lef/$(macro).lef)
export ADDITIONAL_GDS       = $(foreach macro,$(PNR_MACROS),$(PNR_SRAM)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(PNR_MACROS),$(PNR_SRAM)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach macro,$(PNR_MACROS),$(PNR_SRAM)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(PNR_MACROS),$(PNR_SRAM)/lib/$(macro)_fast_1p32V_m55C.lib)

export MACRO_PLACE_HALO    = 20 20
export MACRO_PLACEMENT_TCL = $(PNR_DIR)/macros.tcl

# Macro columns stand at the left and right core edges, so the ports sit on
# the top and bottom edges to keep their nets out of the gaps between macros
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*

# Once the macros are placed, the edge parts that face a macro are excluded as
# well, and macros in rows at the top and bottom open the side edges again
export PRE_IO_PLACEMENT_TCL = $(PNR_DIR)/pins.tcl

# -----------------------------------------------------------------------------
# Corners and timing
# -----------------------------------------------------------------------------

export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT   = 100

# Timing repair keeps the logic of the netlist, with no pin swaps and no
# rebuilt cones. Rebuilt cones left the routed netlist of integer motion
# estimation without an equivalence answer within the budget.
export SKIP_PIN_SWAP     = 1

# -----------------------------------------------------------------------------
# Floorplan, placement and power
# -----------------------------------------------------------------------------

export CORE_UTILIZATION ?= 40

# The mode decision unit has 3,247 port bits on 11,000 cells, so its die is
# sized for the ports rather than for the cells
ifeq ($(PNR_UNIT),md)
export CORE_UTILIZATION = 10
endif
export PLACE_DENSITY    ?= 0.60
export PDN_TCL           = $(PNR_DIR)/pdn.tcl

# Decap cells break metal rule M1.b of the PDK's layout check, so the rows are
# filled with filler cells alone
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

export NUM_CORES ?= 2

# Routing, corner timing and port delay figures for the release check
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff.tcl
