include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_msm_reduce
export DESIGN_NICKNAME = bnt_msm_reduce
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_msm_reduce.sdc

# the full build: chain RAMs A and B in 54 register files of 64x64, RAM C and the window RAM
# in 52 of 32x46
export VERILOG_TOP_PARAMS = FIELD_W 384 WINDOW_BITS 10 WINDOWS_PER_PASS 4 REDUCE_SEGMENTS 16

export ADDITIONAL_LEFS = $(foreach macro,32x46 64x64,$(PLATFORM_DIR)/lef/fakeregfile_$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,32x46 64x64,$(PLATFORM_DIR)/lib/NLDM/fakeregfile_$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Each macro has its pins on one side edge, on the layer that its neighbours block, so the
# channels between macros are kept wide enough for every pin to turn upwards.
export MACRO_PLACE_HALO = 10 4

# 106 macros with their halos take about 90,000 um^2, so the core is sized for them rather than
# by the cells.
export CORE_UTILIZATION = 20
export PLACE_DENSITY = 0.6

# Hold is repaired to 20 ps rather than to zero, because routing and extraction take a few
# picoseconds from ends that the repair after global routing leaves just meeting hold.
export HOLD_SLACK_MARGIN = 20

# Most inputs (the bucket data and the sums) go straight into registers or RAM inputs, and
# their hold repair needs more buffers than the flow allows, so the hook repairs hold again
# after clock tree synthesis.
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))../hold_repair.tcl
