include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_csr
export DESIGN_NICKNAME = bnt_csr
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_csr.sdc

# MAX_LOG_N as bnt_top derives it for the BLS12-381 scalar field and 2^12-entry buffers
export VERILOG_TOP_PARAMS = LANES 4 LOG_ONCHIP 12 FIELD_W 256 MAX_LOG_N 24

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.6
