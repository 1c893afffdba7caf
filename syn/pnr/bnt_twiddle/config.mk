include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_twiddle
export DESIGN_NICKNAME = bnt_twiddle
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_twiddle.sdc

# one lane read port and 2^8-entry tables keep the block near the size of its multiplier
export VERILOG_TOP_PARAMS = LANES 1 LOG_ONCHIP 8 FIELD_W 256

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.6
