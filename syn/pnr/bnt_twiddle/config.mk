include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_twiddle
export DESIGN_NICKNAME = bnt_twiddle
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_twiddle.sdc

# one lane read port and 2^8-entry tables keep the block near the size of its multiplier
export VERILOG_TOP_PARAMS = LANES 1 LOG_ONCHIP 8 FIELD_W 256

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Each macro has its pins on one side edge, on the layer that its neighbours block, so the
# channels between macros are kept wide enough for every pin to turn upwards.
export MACRO_PLACE_HALO = 10 4

export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.6

# Hold is repaired to 20 ps rather than to zero, because routing and extraction took up to 3.9 ps
# from ends that the repair after global routing had left just meeting hold at the BC corner.
export HOLD_SLACK_MARGIN = 20
