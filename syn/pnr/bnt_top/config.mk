include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_top
export DESIGN_NICKNAME = bnt_top
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_top.sdc

# one lane and 2^10-entry buffers, because the full build is about 1.5 million cells
export VERILOG_TOP_PARAMS = LANES 1 LOG_ONCHIP 10 FIELD_W 64 MODULUS 256'h7ffffff900000001

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# The macros are placed by the script in four columns, with their pins off the M5 tracks.
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macro_place.tcl
export MACRO_PLACE_HALO = 2 2

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.55

# Hold is repaired to 20 ps rather than to zero, because routing and extraction take a few
# picoseconds from ends that the repair after global routing leaves just meeting hold.
export HOLD_SLACK_MARGIN = 20
