include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_dma_rd
export DESIGN_NICKNAME = bnt_dma_rd
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_dma_rd.sdc

export VERILOG_TOP_PARAMS = LOG_ONCHIP 12 FIELD_W 256

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.6
