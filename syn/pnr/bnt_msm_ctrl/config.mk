include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_msm_ctrl
export DESIGN_NICKNAME = bnt_msm_ctrl
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_msm_ctrl.sdc

export VERILOG_TOP_PARAMS = FIELD_W 384 PASSES 7

# The 2,990 ports, the combined result in and out among them, need a perimeter of about 310 um,
# so the core is sized by its pins rather than by its cells.
export CORE_UTILIZATION = 10
export PLACE_DENSITY = 0.6

# Most inputs (1,152 bits of the combined result) go straight into registers, and their hold
# repair needs more buffers than the flow allows, so the hook repairs hold again after clock
# tree synthesis.
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))../hold_repair.tcl
