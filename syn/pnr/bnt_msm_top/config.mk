include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_msm_top
export DESIGN_NICKNAME = bnt_msm_top
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_msm_top.sdc

# The test curve at 64 bits with a 16-bit scalar modulus, because the full build holds twelve
# 384-bit multipliers. Windows of 5 bits, two a pass and 16 segments give the bucket RAM and
# the reducer's chain RAMs A and B more than 4,096 bits each, so that they map to macros.
export VERILOG_TOP_PARAMS = FIELD_W 64 MODULUS 384'h3fffffffffffffc7 CURVE_B 2 \
  SCALAR_MODULUS 256'hfff1 WINDOW_BITS 5 WINDOWS_PER_PASS 2 REDUCE_SEGMENTS 16

export ADDITIONAL_LEFS = $(foreach macro,32x46 64x64 128x64,$(PLATFORM_DIR)/lef/fakeregfile_$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,32x46 64x64 128x64,$(PLATFORM_DIR)/lib/NLDM/fakeregfile_$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# The macros are placed by the script in four columns, with their pins off the M5 tracks.
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macro_place.tcl
export MACRO_PLACE_HALO = 2 2

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.55

# Hold is repaired to 20 ps rather than to zero, because routing and extraction take a few
# picoseconds from ends that the repair after global routing leaves just meeting hold.
export HOLD_SLACK_MARGIN = 20
