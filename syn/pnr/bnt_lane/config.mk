include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_lane
export DESIGN_NICKNAME = bnt_lane
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_lane.sdc

export VERILOG_TOP_PARAMS = FIELD_W 256

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.6
