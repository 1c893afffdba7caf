include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_agen
export DESIGN_NICKNAME = bnt_agen
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_agen.sdc

export VERILOG_TOP_PARAMS = LANES 4 LOG_ONCHIP 12 FIELD_W 256

# The 11,004 ports, forty 256-bit scratchpad, twiddle and lane buses among them, need a
# perimeter of about 1,150 um, so the core is sized by its pins rather than by its cells,
# which fill under 2% of it.
export CORE_UTILIZATION = 1.8
export PLACE_DENSITY = 0.6

# The tree spans the pins around the whole core, so its insertion delay reaches about 330 ps,
# and some 2,600 inputs that go straight into registers each need that much delay. The flow's
# repair after clock tree synthesis stops at its buffer limit with hold short by up to 270 ps,
# so the hook repairs hold again with a larger budget.
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))../hold_repair.tcl
