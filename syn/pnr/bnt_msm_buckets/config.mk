include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_msm_buckets
export DESIGN_NICKNAME = bnt_msm_buckets
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_msm_buckets.sdc

# The full build's 2,048 points of 1,152 bits take 288 macros, so the RAM is taken at 384 bits
# with two windows of 6 bits, 64 points in 18 register files of 64x64.
export VERILOG_TOP_PARAMS = FIELD_W 384 WINDOW_BITS 6 WINDOWS_PER_PASS 2

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Each macro has its pins on one side edge, on the layer that its neighbours block, so the
# channels between macros are kept wide enough for every pin to turn upwards.
export MACRO_PLACE_HALO = 10 4

export CORE_UTILIZATION = 20
export PLACE_DENSITY = 0.6

# Hold is repaired to 20 ps rather than to zero, because routing and extraction take a few
# picoseconds from ends that the repair after global routing leaves just meeting hold.
export HOLD_SLACK_MARGIN = 20

# The write data go straight into the RAMs' write pins, which hold for 50 ps, and their hold
# repair needs more buffers than the flow allows, so the hook repairs hold again after clock
# tree synthesis.
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))../hold_repair.tcl
