# layout of the blocks under syn/pnr, each from its own synthesis netlist

LAYOUT_TOOL ?= laypnr
PNR_NTT_BLOCKS ?= bnt_top bnt_mont_mul bnt_lane bnt_twiddle bnt_dma_rd bnt_dma_wr bnt_csr bnt_cmd_queue \
  bnt_seq bnt_agen
PNR_MSM_BLOCKS ?= bnt_msm_top bnt_msm_csr bnt_msm_queue bnt_msm_ctrl bnt_msm_dma bnt_msm_loader \
  bnt_msm_recoder bnt_msm_sched bnt_msm_buckets bnt_msm_reduce bnt_msm_padd_steps bnt_mont_mul_384
PNR_BLOCKS ?= $(PNR_NTT_BLOCKS) $(PNR_MSM_BLOCKS)
PNR_CORES ?= 4

# each engine's blocks are read from that engine's file list
PNR_FILES = $(if $(filter $(1),$(PNR_MSM_BLOCKS)),rtl/msm.f,rtl/bnt.f)

PNR_CONFIG = $(CURDIR)/syn/pnr/$(1)/config.mk
PNR_WORK = $(abspath $(BUILD)/pnr/$(1))
PNR_RESULTS = $(call PNR_WORK,$(1))/results/asap7/$(1)/base
# the flow's own targets are not safe to run in parallel, so each block runs serially
PNR_FLOW_MAKE = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) \
  DESIGN_CONFIG=$(call PNR_CONFIG,$(1)) WORK_HOME=$(call PNR_WORK,$(1)) \
  OPENROAD_EXE=$(shell command -v $(LAYOUT_TOOL)) NUM_CORES=$(PNR_CORES)
PNR_PAIRS = $(if $(1),$(word 1,$(1))=$(word 2,$(1)) $(call PNR_PAIRS,$(wordlist 3,$(words $(1)),$(1))))
PNR_SETTING = $(shell $(call PNR_FLOW_MAKE,$(1)) print-$(2) | sed -n 's/^$(2): //p')

# A block's folder is named by its nickname, and its top module is DESIGN_NAME, so that one
# module can be laid out at two sizes.
PNR_TOP = $(call PNR_SETTING,$(1),DESIGN_NAME)
PNR_SDC = $(call PNR_SETTING,$(1),SDC_FILE)
PNR_PARAMS = $(call PNR_PAIRS,$(call PNR_SETTING,$(1),VERILOG_TOP_PARAMS))
PNR_FLOW = $(call PNR_FLOW_MAKE,$(1)) SYNTH_NETLIST_FILES=$(call PNR_WORK,$(1))/synth/$(2).v

.PHONY: pnr-report pnr-report-msm $(addprefix pnr-,$(PNR_BLOCKS)) \
  $(addprefix pnr-layout-,$(PNR_BLOCKS))

# The judge fails a block on a negative setup or hold slack at either corner, a router
# violation, an unrouted net or a report it cannot read. make pnr-BLOCK lays out one block and
# judges it, and make pnr lays out every block and judges them all in one table.
$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%: pnr-layout-%
	$(PYTHON) tools/pnr_report.py $(call PNR_WORK,$*)

# the judge on the blocks as laid out, without running them again
pnr-report:
	$(PYTHON) tools/pnr_report.py $(foreach block,$(PNR_BLOCKS),$(call PNR_WORK,$(block)))

pnr-report-msm:
	$(PYTHON) tools/pnr_report.py $(foreach block,$(PNR_MSM_BLOCKS),$(call PNR_WORK,$(block)))

# A netlist that misses the clock in synthesis still goes on to layout, which times it again.
# Each stage's database is removed once the block is finished, because the stages of all blocks
# together take some 70 GB, and the final database, netlist and reports are kept.
$(addprefix pnr-layout-,$(PNR_BLOCKS)): pnr-layout-%:
	rm -rf $(addprefix $(call PNR_WORK,$*)/,synth results logs reports objects end_time)
	mkdir -p $(call PNR_WORK,$*)/synth
	date +%s > $(call PNR_WORK,$*)/start_time
	SYNTH_TOP=$(call PNR_TOP,$*) SYNTH_FILES=$(call PNR_FILES,$*) SYNTH_OUT=$(call PNR_WORK,$*)/synth \
	  SYNTH_SDC="$(call PNR_SDC,$*)" SYNTH_PARAMS="$(call PNR_PARAMS,$*)" \
	  SYNTH_LIBS="$(ASAP7_SLOW_LIBS)" SYNTH_MACRO_LIBS="$(ASAP7_MACRO_LIBS)" \
	  SYNTH_DONT_USE="$(ASAP7_DONT_USE)" SYNTH_THREADS=$(PNR_CORES) \
	  $(SYNTH) > $(call PNR_WORK,$*)/synth/synth.log 2>&1 || test -s $(call PNR_WORK,$*)/synth/$(call PNR_TOP,$*).v
	$(call PNR_FLOW,$*,$(call PNR_TOP,$*)) synth
	$(call PNR_FLOW,$*,$(call PNR_TOP,$*)) -o $(call PNR_RESULTS,$*)/1_2_yosys.v \
	  -o $(call PNR_RESULTS,$*)/1_2_yosys.sdc finish
	find $(call PNR_RESULTS,$*) -maxdepth 1 -name '*.odb' ! -name '6_final.odb' -delete
	date +%s > $(call PNR_WORK,$*)/end_time
