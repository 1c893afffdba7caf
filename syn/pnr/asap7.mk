export LAYOUT_SETTINGS := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# reset paths go untimed until the reset net is buffered after global placement
export PRE_FLOORPLAN_TCL = $(LAYOUT_SETTINGS)/reset_untimed.tcl
export PRE_RESIZE_TCL = $(LAYOUT_SETTINGS)/reset_timed.tcl
export PRE_DETAIL_PLACE_TCL = $(LAYOUT_SETTINGS)/reset_timed.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(LAYOUT_SETTINGS)/reset_timed.tcl
export PRE_CTS_TCL = $(LAYOUT_SETTINGS)/reset_timed.tcl

export POST_FINAL_REPORT_TCL = $(LAYOUT_SETTINGS)/signoff_report.tcl
