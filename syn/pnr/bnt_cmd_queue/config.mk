include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_cmd_queue
export DESIGN_NICKNAME = bnt_cmd_queue
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_cmd_queue.sdc

# MAX_LOG_N as bnt_top derives it for the BLS12-381 scalar field and 2^12-entry buffers
export VERILOG_TOP_PARAMS = LOG_ONCHIP 12 FIELD_W 256 \
  MODULUS 256'h73eda753299d7d483339d80809a1d80553bda402fffe5bfeffffffff00000001 \
  MAX_LOG_N 24

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.6
