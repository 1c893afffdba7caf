include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_top
export DESIGN_NICKNAME = bnt_top
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_top.sdc

# one lane and 2^10-entry buffers, because the full build is about 1.5 million cells
export VERILOG_TOP_PARAMS = LANES 1 LOG_ONCHIP 10 FIELD_W 64 MODULUS 256'h7ffffff900000001

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Each macro has its pins on one side edge, on the layer that its neighbours block, so the
# channels between macros are kept wide enough for every pin to turn upwards.
export MACRO_PLACE_HALO = 10 4

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.55
