# OpenROAD flow settings for the layout of htm_top or of one unit. The caller sets HTM_UNIT, HTM_NETLIST
# (its synthesized netlist), HTM_MACROS (the RAM macros it instantiates) and HTM_LAYOUT_DIR (this folder).

export DESIGN_NAME = $(HTM_UNIT)
export DESIGN_NICKNAME = $(HTM_UNIT)
export PLATFORM = asap7

export SYNTH_NETLIST_FILES = $(HTM_NETLIST)
export SDC_FILE = $(HTM_LAYOUT_DIR)/$(if $(filter htm_top,$(HTM_UNIT)),htm_top.sdc,unit.sdc)

# RAM MACROS
export ADDITIONAL_LEFS = $(foreach macro,$(HTM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HTM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# A unit is timed with a mode for each corner (tools/align_ports.tcl), so the flow itself reads the
# libraries of CORNER only. The whole block has both corners in the flow's one mode.
export CORNER = WC
ifeq ($(HTM_UNIT),htm_top)
export CORNERS = WC BC
else
export HTM_CORNERS = WC BC
endif
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# Units whose macros crowd their pins into a corner (htm_rd, htm_buf) route only with more room.
export CORE_UTILIZATION = $(or $(HTM_CORE_UTILIZATION),35)
export PLACE_DENSITY = $(or $(HTM_PLACE_DENSITY),0.50)
export TNS_END_PERCENT = 100

# The cell buffer is 256 RAM macros around its crossbars. Its core fits the macro array of
# buf_macros.tcl, with a band across the middle for the crossbars, in place of a utilization.
ifeq ($(HTM_UNIT),htm_buf)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 816.48 1564.32
export CORE_AREA = 2.16 2.16 814.32 1562.16
export MACRO_PLACEMENT_TCL = $(HTM_LAYOUT_DIR)/buf_macros.tcl
export IO_CONSTRAINTS = $(HTM_LAYOUT_DIR)/buf_pins.tcl
endif

# The reset tree is buffered from placement on, so the SDC times the asynchronous pins.
export HTM_TIME_RESETS = 1

# Hold is repaired to a margin, so that the detailed route keeps it positive at the fast corner.
export HOLD_SLACK_MARGIN = 25

# The whole block loses about 45 ps of setup slack from global to detailed routing, so its repairs
# aim above zero, and hold repair stops short of that margin too.
export SETUP_SLACK_MARGIN = $(if $(filter htm_top,$(HTM_UNIT)),50,0)

# Slack of each corner and the unrouted nets, for scripts/check_pnr.py
export POST_FINAL_REPORT_TCL = $(HTM_LAYOUT_DIR)/signoff.tcl
