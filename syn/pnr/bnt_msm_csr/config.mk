include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_msm_csr
export DESIGN_NICKNAME = bnt_msm_csr
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_msm_csr.sdc

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.6
