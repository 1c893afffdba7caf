include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_msm_queue
export DESIGN_NICKNAME = bnt_msm_queue
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_msm_queue.sdc

# The 1,818 ports, two 512-bit beats among them, need a perimeter of about 190 um, so the core
# is sized by its pins rather than by its cells.
export CORE_UTILIZATION = 12
export PLACE_DENSITY = 0.6
