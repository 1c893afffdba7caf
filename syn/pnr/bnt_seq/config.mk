include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_seq
export DESIGN_NICKNAME = bnt_seq
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_seq.sdc

export VERILOG_TOP_PARAMS = LANES 4 LOG_ONCHIP 12 FIELD_W 256 \
  MODULUS 256'h73eda753299d7d483339d80809a1d80553bda402fffe5bfeffffffff00000001

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.6
