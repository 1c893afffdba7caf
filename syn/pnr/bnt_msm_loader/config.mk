include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_msm_loader
export DESIGN_NICKNAME = bnt_msm_loader
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_msm_loader.sdc

export VERILOG_TOP_PARAMS = FIELD_W 384

export ADDITIONAL_LEFS = $(foreach macro,64x64 128x64,$(PLATFORM_DIR)/lef/fakeregfile_$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,64x64 128x64,$(PLATFORM_DIR)/lib/NLDM/fakeregfile_$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# The x and y RAMs are 128x64 register files, placed by the script with their pins off the M5
# tracks, as in the reduced top levels.
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macro_place.tcl
export MACRO_PLACE_HALO = 2 2

# The core is sized for the columns of six 128x64 register files (202 um) rather than by its
# cells.
export CORE_UTILIZATION = 15
export PLACE_DENSITY = 0.55

# Hold is repaired to 20 ps rather than to zero, because routing and extraction take a few
# picoseconds from ends that the repair after global routing leaves just meeting hold.
export HOLD_SLACK_MARGIN = 20

# The beats go straight into registers and into the RAMs' write pins, which hold for 50 ps,
# and their hold repair needs more buffers than the flow allows, so the hook repairs hold
# again after clock tree synthesis.
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))../hold_repair.tcl
