include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_msm_dma
export DESIGN_NICKNAME = bnt_msm_dma
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_msm_dma.sdc

export VERILOG_TOP_PARAMS = FIELD_W 384

# The 4,332 ports, four 512-bit beats and a result of 1,152 bits among them, need a perimeter of
# about 490 um, so the core is sized by its pins rather than by its cells.
export CORE_UTILIZATION = 16
export PLACE_DENSITY = 0.6

# Most inputs (the read data and the result) go straight into registers, and their hold
# repair needs more buffers than the flow allows, so the hook repairs hold again after clock
# tree synthesis.
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))../hold_repair.tcl
