include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_msm_sched
export DESIGN_NICKNAME = bnt_msm_sched
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_msm_sched.sdc

# the full build: a busy bitmap of 2,048 buckets, and the retry slots in 34 register files of
# 32x46
export VERILOG_TOP_PARAMS = FIELD_W 384 WINDOW_BITS 10 WINDOWS_PER_PASS 4

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY = fake.*

# Each macro has its pins on one side edge, on the layer that its neighbours block, so the
# channels between macros are kept wide enough for every pin to turn upwards.
export MACRO_PLACE_HALO = 10 4

# The 6,606 ports, points and sums of 1,152 bits among them, need a perimeter of about 740 um,
# so the core is sized by its pins rather than by its cells.
export CORE_UTILIZATION = 18
export PLACE_DENSITY = 0.6

# Hold is repaired to 20 ps rather than to zero, because routing and extraction take a few
# picoseconds from ends that the repair after global routing leaves just meeting hold.
export HOLD_SLACK_MARGIN = 20

# Most inputs (the items' coordinates, the bucket data and the sums) go straight into
# registers, and their hold repair needs more buffers than the flow allows, so the hook
# repairs hold again after clock tree synthesis.
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))../hold_repair.tcl
