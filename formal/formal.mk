SBY ?= sby
FORMAL_BUILD ?= $(BUILD)/formal
# wall-clock limit of one proof in seconds, a proof cut off by it fails
FORMAL_TIMEOUT ?= 1800

# proofs as unit.task, each a task of the unit's script in formal/<unit>
FORMAL_PROOFS := fifo.depth3 fifo.depth4 fifo.depth16 dma.tags cmdq.ring5 cmdq.reach seq.owners seq.any_slot \
  mul.prefix mul.adder mul.adder_wide mul.leaf mul.tree mul.product mul.low mul.reduce mul.full \
  sched.queue3 sched.queue4 sched.queue8 reduce.k1s4 reduce.k2s4 reduce.k4s2 reduce.k2s2t \
  loader.order loader.bad loader.reach
FORMAL_SBY_fifo := fifo.sby
FORMAL_SBY_dma := dma.sby
FORMAL_SBY_cmdq := cmdq.sby
FORMAL_SBY_seq := seq.sby
FORMAL_SBY_mul := mont_mul.sby
FORMAL_SBY_sched := sched.sby
FORMAL_SBY_reduce := reduce.sby
FORMAL_SBY_loader := loader.sby

# simulations as unit.name, parameters in FORMAL_SIM_PARAMS_<unit>.<name>
FORMAL_SIMS := fifo.depth3 fifo.depth4 fifo.depth16 dma.onchip4 dma.onchip6 cmdq.ring4 cmdq.ring9 seq.in_order seq.any_slot \
  mont_mul.w16 mul_parts.w16 sched.queue3 sched.queue32 reduce.k2s4 reduce.k1s2t loader.w8

FORMAL_SIM_FILES_fifo := rtl/common/bnt_fifo.sv formal/fifo/bnt_fifo_formal.sv \
  formal/fifo/bnt_fifo_formal_sva.sv formal/fifo/bnt_fifo_formal_tb.sv
FORMAL_SIM_TOP_fifo := bnt_fifo_formal_tb
FORMAL_SIM_DUT_fifo := bnt_fifo
FORMAL_SIM_PARAMS_fifo.depth3 := -GDEPTH=3
FORMAL_SIM_PARAMS_fifo.depth4 := -GDEPTH=4
FORMAL_SIM_PARAMS_fifo.depth16 := -GDEPTH=16

FORMAL_SIM_FILES_dma := rtl/bnt_pkg.sv rtl/dma/bnt_dma_pkg.sv rtl/dma/bnt_dma_rd.sv \
  formal/dma/bnt_dma_rd_formal.sv formal/dma/bnt_dma_rd_formal_sva.sv \
  formal/dma/bnt_dma_rd_formal_tb.sv
FORMAL_SIM_TOP_dma := bnt_dma_rd_formal_tb
FORMAL_SIM_DUT_dma := bnt_dma_rd
FORMAL_SIM_PARAMS_dma.onchip4 := -GLOG_ONCHIP=4
FORMAL_SIM_PARAMS_dma.onchip6 := -GLOG_ONCHIP=6

FORMAL_SIM_FILES_cmdq := rtl/bnt_pkg.sv rtl/cmdq/bnt_cmd_queue.sv \
  formal/cmdq/bnt_cmd_queue_formal.sv formal/cmdq/bnt_cmd_queue_formal_sva.sv \
  formal/cmdq/bnt_cmd_queue_formal_tb.sv
FORMAL_SIM_TOP_cmdq := bnt_cmd_queue_formal_tb
FORMAL_SIM_DUT_cmdq := bnt_cmd_queue
FORMAL_SIM_PARAMS_cmdq.ring4 := -GRING_SIZE=4
FORMAL_SIM_PARAMS_cmdq.ring9 := -GRING_SIZE=9

FORMAL_SIM_FILES_seq := rtl/bnt_pkg.sv rtl/common/bnt_fifo.sv rtl/seq/bnt_seq_bitrev.sv \
  rtl/seq/bnt_seq_fourstep_req.sv rtl/seq/bnt_seq_fourstep_batches.sv \
  rtl/seq/bnt_seq_fourstep.sv rtl/seq/bnt_seq_first_error.sv \
  rtl/seq/bnt_seq_resident.sv rtl/seq/bnt_seq.sv formal/seq/bnt_seq_formal.sv \
  formal/seq/bnt_seq_formal_sva.sv formal/seq/bnt_seq_formal_tb.sv
FORMAL_SIM_TOP_seq := bnt_seq_formal_tb
FORMAL_SIM_DUT_seq := bnt_seq
FORMAL_SIM_PARAMS_seq.in_order := -GANY_SLOT=0
FORMAL_SIM_PARAMS_seq.any_slot := -GANY_SLOT=1

# the multiplier's proof harness is in formal/mul, its assertion twins in formal/mont_mul
FORMAL_SIM_FILES_mont_mul := rtl/bnt_pkg.sv -F rtl/mont_mul.f formal/mul/bnt_mont_mul_formal.sv \
  formal/mont_mul/bnt_mont_mul_formal_sva.sv formal/mont_mul/bnt_mont_mul_formal_tb.sv
FORMAL_SIM_TOP_mont_mul := bnt_mont_mul_formal_tb
FORMAL_SIM_DUT_mont_mul := bnt_mont_mul
FORMAL_SIM_PARAMS_mont_mul.w16 :=

FORMAL_SIM_FILES_mul_parts := rtl/bnt_pkg.sv -F rtl/mont_mul.f \
  $(addprefix formal/mul/,bnt_prefix_adder_formal.sv bnt_mul_adder_formal.sv bnt_mul_leaf_formal.sv \
  bnt_mul_tree_formal.sv bnt_mul_product_formal.sv bnt_mul_low_formal.sv bnt_mul_reduce_formal.sv) \
  $(addprefix formal/mont_mul/,bnt_prefix_adder_formal_sva.sv bnt_mul_adder_formal_sva.sv \
  bnt_mul_leaf_formal_sva.sv bnt_mul_tree_formal_sva.sv bnt_mul_product_formal_sva.sv \
  bnt_mul_low_formal_sva.sv bnt_mul_reduce_formal_sva.sv bnt_mul_parts_formal_tb.sv)
FORMAL_SIM_TOP_mul_parts := bnt_mul_parts_formal_tb
FORMAL_SIM_DUT_mul_parts := bnt_mul_adder bnt_mul_leaf bnt_mul_tree bnt_mul_product bnt_mul_low bnt_mul_reduce
FORMAL_SIM_PARAMS_mul_parts.w16 :=

FORMAL_SIM_FILES_sched := rtl/bnt_pkg.sv rtl/msm/bnt_msm_pkg.sv rtl/common/bnt_fifo.sv \
  rtl/common/bnt_ram_1r1w.sv rtl/common/bnt_prefix_adder.sv rtl/msm/bnt_msm_sched.sv \
  formal/sched/bnt_msm_sched_formal.sv formal/sched/bnt_msm_sched_formal_sva.sv \
  formal/sched/bnt_msm_sched_formal_tb.sv
FORMAL_SIM_TOP_sched := bnt_msm_sched_formal_tb
FORMAL_SIM_DUT_sched := bnt_msm_sched
FORMAL_SIM_PARAMS_sched.queue3 := -GQUEUE_DEPTH=3 -GZERO_CLASS=1
FORMAL_SIM_PARAMS_sched.queue32 := -GQUEUE_DEPTH=32

FORMAL_SIM_FILES_reduce := rtl/bnt_pkg.sv rtl/msm/bnt_msm_pkg.sv rtl/common/bnt_ram_1r1w.sv \
  $(addprefix rtl/msm/,$(shell cat rtl/msm/reduce.f)) formal/reduce/bnt_msm_reduce_formal.sv \
  formal/reduce/bnt_msm_reduce_formal_sva.sv formal/reduce/bnt_msm_reduce_formal_tb.sv
FORMAL_SIM_TOP_reduce := bnt_msm_reduce_formal_tb
FORMAL_SIM_DUT_reduce := bnt_msm_reduce
FORMAL_SIM_PARAMS_reduce.k2s4 :=
FORMAL_SIM_PARAMS_reduce.k1s2t := -GWINDOWS_PER_PASS=1 -GREDUCE_SEGMENTS=2 -GPRIORITY_T_FIRST=1

FORMAL_SIM_FILES_loader := rtl/bnt_pkg.sv rtl/msm/bnt_msm_pkg.sv rtl/common/bnt_fifo.sv \
  rtl/common/bnt_ram_1r1w.sv rtl/msm/bnt_msm_loader.sv formal/loader/bnt_msm_loader_formal.sv \
  formal/loader/bnt_msm_loader_formal_sva.sv formal/loader/bnt_msm_loader_formal_tb.sv
FORMAL_SIM_TOP_loader := bnt_msm_loader_formal_tb
FORMAL_SIM_DUT_loader := bnt_msm_loader
FORMAL_SIM_PARAMS_loader.w8 :=

# proofs that need more time than make formal has in CI, run by make formal-long
FORMAL_LONG := seq.owners

.PHONY: formal formal-long formal-sim

formal: $(addprefix formal-proof-,$(filter-out $(FORMAL_LONG),$(FORMAL_PROOFS)))

formal-long: $(addprefix formal-proof-,$(FORMAL_LONG))

formal-sim: $(addprefix formal-sim-,$(FORMAL_SIMS))

# sby exits with 0 on a pass only, and the status line is checked as well
formal-proof-%:
	$(eval unit := $(word 1,$(subst ., ,$*)))
	$(eval task := $(word 2,$(subst ., ,$*)))
	mkdir -p $(FORMAL_BUILD)
	cd formal/$(unit) && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(abspath $(FORMAL_BUILD))/$* $(FORMAL_SBY_$(unit)) $(task) \
	  > $(abspath $(FORMAL_BUILD))/$*.log 2>&1 || (tail -20 $(abspath $(FORMAL_BUILD))/$*.log; false)
	grep -q 'DONE (PASS, rc=0)' $(FORMAL_BUILD)/$*.log

formal-sim-%:
	$(eval unit := $(word 1,$(subst ., ,$*)))
	mkdir -p $(FORMAL_BUILD)/sim
	$(call SIM_RUN,$(FORMAL_SIM_TOP_$(unit)),$(FORMAL_SIM_DUT_$(unit)),$(SEED)) \
	  $(FORMAL_SIM_FILES_$(unit)) $(FORMAL_SIM_PARAMS_$*) \
	  > $(FORMAL_BUILD)/sim/$*.log 2>&1 || (tail -20 $(FORMAL_BUILD)/sim/$*.log; false)
	grep -E '^$(unit): [1-9][0-9]* ' $(FORMAL_BUILD)/sim/$*.log
