include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_msm_padd_steps
export DESIGN_NICKNAME = bnt_msm_padd_steps
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_msm_padd.sdc

# No parameters are set, because the module's defaults are the full build (the BLS12-381 base
# field, CURVE_B 4 and the package's multiplier latency).

# The 17,318 ports, the points in and out and the 36 buses of 384 bits to and from the
# multipliers, need a perimeter of about 1,950 um at the scheduler's spacing (6,606 ports on
# 740 um), so the core is sized by its pins rather than by its cells.
export CORE_UTILIZATION = 13
export PLACE_DENSITY = 0.6

# Hold is repaired to 20 ps rather than to zero, because routing and extraction take a few
# picoseconds from ends that the repair after global routing leaves just meeting hold.
export HOLD_SLACK_MARGIN = 20

# Setup is repaired to 150 ps rather than to zero, because hold repair pads the input paths
# through the adders down to the setup margin at estimated parasitics, and with a margin of
# zero routing took another 121 ps from them.
export SETUP_SLACK_MARGIN = 150

# Both points (2,304 bits) go straight into registers, and their hold repair needs more
# buffers than the flow allows, so the hook repairs hold again after clock tree synthesis.
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))../hold_repair.tcl
