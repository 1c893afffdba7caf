include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_msm_recoder
export DESIGN_NICKNAME = bnt_msm_recoder
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_msm_recoder.sdc

export VERILOG_TOP_PARAMS = FIELD_W 384 WINDOW_BITS 10 WINDOWS_PER_PASS 4

# The 1,819 ports, a point of 768 bits in and out among them, need a perimeter of about 190 um,
# so the core is sized by its pins rather than by its cells.
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.6

# The point goes straight into registers, yet hold is left to the flow's own repair. Its repair
# after clock tree synthesis stops at the buffer limit with about 220 inputs short of hold, and
# the repair after global routing closes them with slack to spare at both corners.
