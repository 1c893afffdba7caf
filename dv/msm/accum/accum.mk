# bucket RAM, scheduler and reducer: unit benches on a stand-in adder and lint of the units alone

ACCUM_FILES := rtl/bnt_pkg.sv rtl/common/bnt_prefix_adder.sv rtl/common/bnt_ram_1r1w.sv \
  rtl/common/bnt_fifo.sv rtl/msm/bnt_msm_pkg.sv -F rtl/msm/accum.f -F rtl/msm/reduce.f
ACCUM_TB_FILES := $(ACCUM_FILES) dv/msm/accum/tb_msm_group.sv
ACCUM_TOPS := bnt_msm_buckets bnt_msm_sched bnt_msm_reduce
ACCUM_NARROW := -GFIELD_W=64 "-GMODULUS=384'h3fffffffffffffc7"
ACCUM_SCALAR_R := "-GSCALAR_MODULUS=256'h73eda753299d7d483339d80809a1d80553bda402fffe5bfeffffffff00000001"

# scheduler: window bits, windows per pass and retry queue depth
SCHED_BUILDS := c10k4 c6k4 c4k1 c6k3q64
sched_c10k4_PARAMS := -GWINDOW_BITS=10 -GWINDOWS_PER_PASS=4
sched_c6k4_PARAMS := -GWINDOW_BITS=6 -GWINDOWS_PER_PASS=4
sched_c4k1_PARAMS := -GWINDOW_BITS=4 -GWINDOWS_PER_PASS=1
sched_c6k3q64_PARAMS := -GWINDOW_BITS=6 -GWINDOWS_PER_PASS=3 -GQUEUE_DEPTH=64

test-msm-sched-%:
	mkdir -p $(BUILD)/msm-sched/$*
	$(call SIM_RUN,tb_msm_sched,bnt_msm_sched bnt_msm_buckets,$(SEED)) $(ACCUM_TB_FILES) \
	  dv/msm/accum/tb_msm_sched.sv $(ACCUM_NARROW) $(sched_$*_PARAMS) +seed=$(SEED) \
	  > $(BUILD)/msm-sched/$*/sim.log 2>&1 || (tail -20 $(BUILD)/msm-sched/$*/sim.log; false)
	grep -E '^sched: [1-9][0-9]* passed, 0 failed$$' $(BUILD)/msm-sched/$*/sim.log

# Reducer: window bits, windows per pass and segments, with the bucket contents and the
# arbitration order. T1 puts T additions ahead of R additions and F gives the lowest chain
# the first slot; the production order takes R additions first and rotates over the chains.
REDUCE_BUILDS := c4k4s8 c4k2s2one c5k1s1 c6k3s4 c6k2s8t c6k2s8f c10k4s16f c8k4s1one c12k1s32 \
  c10k4s16r c10k4s16rt
reduce_c4k4s8_PARAMS := -GWINDOW_BITS=4 -GWINDOWS_PER_PASS=4 -GREDUCE_SEGMENTS=8 +abort
reduce_c4k2s2one_PARAMS := -GWINDOW_BITS=4 -GWINDOWS_PER_PASS=2 -GREDUCE_SEGMENTS=2 +mode=one
reduce_c5k1s1_PARAMS := -GWINDOW_BITS=5 -GWINDOWS_PER_PASS=1 -GREDUCE_SEGMENTS=1 +abort
reduce_c6k3s4_PARAMS := -GWINDOW_BITS=6 -GWINDOWS_PER_PASS=3 -GREDUCE_SEGMENTS=4
reduce_c6k2s8t_PARAMS := -GWINDOW_BITS=6 -GWINDOWS_PER_PASS=2 -GREDUCE_SEGMENTS=8 \
  -GPRIORITY_T_FIRST=1
reduce_c6k2s8f_PARAMS := -GWINDOW_BITS=6 -GWINDOWS_PER_PASS=2 -GREDUCE_SEGMENTS=8 -GPRIORITY_FIXED=1
reduce_c10k4s16f_PARAMS := -GWINDOW_BITS=10 -GWINDOWS_PER_PASS=4 -GREDUCE_SEGMENTS=16 \
  -GPRIORITY_FIXED=1 +abort
reduce_c8k4s1one_PARAMS := -GWINDOW_BITS=8 -GWINDOWS_PER_PASS=4 -GREDUCE_SEGMENTS=1 +mode=one
reduce_c12k1s32_PARAMS := -GWINDOW_BITS=12 -GWINDOWS_PER_PASS=1 -GREDUCE_SEGMENTS=32
# the default window parameters with SCALAR_MODULUS r, which give the cycle counts of a pass and
# of the combination
reduce_c10k4s16r_PARAMS := -GWINDOW_BITS=10 -GWINDOWS_PER_PASS=4 -GREDUCE_SEGMENTS=16 \
  $(ACCUM_SCALAR_R)
reduce_c10k4s16rt_PARAMS := $(reduce_c10k4s16r_PARAMS) -GPRIORITY_T_FIRST=1

test-msm-reduce-%:
	mkdir -p $(BUILD)/msm-reduce/$*
	$(call SIM_RUN,tb_msm_reduce,bnt_msm_reduce bnt_msm_buckets,$(SEED)) $(ACCUM_TB_FILES) \
	  dv/msm/accum/tb_msm_reduce.sv $(ACCUM_NARROW) $(reduce_$*_PARAMS) +seed=$(SEED) \
	  > $(BUILD)/msm-reduce/$*/sim.log 2>&1 || (tail -20 $(BUILD)/msm-reduce/$*/sim.log; false)
	grep -E '^perf: ' $(BUILD)/msm-reduce/$*/sim.log
	grep -E '^reduce: [1-9][0-9]* passed, 0 failed$$' $(BUILD)/msm-reduce/$*/sim.log

# The point adder on the test curve, against bucket sums, window results and the combination of
# the reference model, compared projectively.
ACCUM_PADD_FILES := rtl/bnt_pkg.sv -F rtl/mont_mul.f rtl/common/bnt_ram_1r1w.sv \
  rtl/common/bnt_fifo.sv rtl/msm/bnt_msm_pkg.sv -F rtl/msm/arith.f -F rtl/msm/accum.f \
  -F rtl/msm/reduce.f dv/msm/accum/tb_msm_group.sv +define+ACCUM_REAL_ADDER
ACCUM_PADD_SCHED := --window-bits 6 --windows-per-pass 4

test-msm-sched-padd:
	mkdir -p $(BUILD)/msm-sched/padd
	$(PYTHON) dv/msm/accum/accum_vectors.py sched --out $(BUILD)/msm-sched/padd --seed $(SEED) \
	  $(ACCUM_PADD_SCHED)
	$(call SIM_RUN,tb_msm_sched,bnt_msm_sched bnt_msm_buckets bnt_msm_padd,$(SEED)) \
	  $(ACCUM_PADD_FILES) dv/msm/accum/tb_msm_sched.sv $(ACCUM_NARROW) -GCURVE_B=2 \
	  -GWINDOW_BITS=6 -GWINDOWS_PER_PASS=4 +vectors=$(BUILD)/msm-sched/padd +seed=$(SEED) \
	  > $(BUILD)/msm-sched/padd/sim.log 2>&1 || (tail -20 $(BUILD)/msm-sched/padd/sim.log; false)
	grep -E '^sched: 1 passed, 0 failed$$' $(BUILD)/msm-sched/padd/sim.log

# reducer on the point adder: the smallest window, and the default window parameters
REDUCE_PADD_BUILDS := c4k4s2 c10k4s16
reduce_padd_c4k4s2_WINDOWS := 4 4 2
reduce_padd_c10k4s16_WINDOWS := 10 4 16

test-msm-reduce-padd-%:
	mkdir -p $(BUILD)/msm-reduce/padd-$*
	$(eval windows := $(reduce_padd_$*_WINDOWS))
	$(PYTHON) dv/msm/accum/accum_vectors.py reduce --out $(BUILD)/msm-reduce/padd-$* --seed $(SEED) \
	  --window-bits $(word 1,$(windows)) --windows-per-pass $(word 2,$(windows)) \
	  --reduce-segments $(word 3,$(windows))
	$(call SIM_RUN,tb_msm_reduce,bnt_msm_reduce bnt_msm_buckets bnt_msm_padd,$(SEED)) \
	  $(ACCUM_PADD_FILES) dv/msm/accum/tb_msm_reduce.sv $(ACCUM_NARROW) -GCURVE_B=2 \
	  -GWINDOW_BITS=$(word 1,$(windows)) -GWINDOWS_PER_PASS=$(word 2,$(windows)) \
	  -GREDUCE_SEGMENTS=$(word 3,$(windows)) +vectors=$(BUILD)/msm-reduce/padd-$* +seed=$(SEED) \
	  > $(BUILD)/msm-reduce/padd-$*/sim.log 2>&1 || (tail -20 $(BUILD)/msm-reduce/padd-$*/sim.log; false)
	grep -E '^reduce: [1-9][0-9]* passed, 0 failed$$' $(BUILD)/msm-reduce/padd-$*/sim.log

# the RAMs in the register-file macro models, in four states so that a read of the address being
# written shows as unknown
test-msm-sched-macros:
	mkdir -p $(BUILD)/msm-sched/macros
	$(call SIM_PLAIN,tb_msm_sched,$(SEED)) $(ACCUM_TB_FILES) dv/msm/accum/tb_msm_sched.sv \
	  $(RAM_MACRO_OPTIONS) $(ACCUM_NARROW) $(sched_c6k4_PARAMS) +seed=$(SEED) \
	  > $(BUILD)/msm-sched/macros/sim.log 2>&1 || (tail -20 $(BUILD)/msm-sched/macros/sim.log; false)
	grep -E '^sched: [1-9][0-9]* passed, 0 failed$$' $(BUILD)/msm-sched/macros/sim.log

test-msm-reduce-macros:
	mkdir -p $(BUILD)/msm-reduce/macros
	$(call SIM_PLAIN,tb_msm_reduce,$(SEED)) $(ACCUM_TB_FILES) dv/msm/accum/tb_msm_reduce.sv \
	  $(RAM_MACRO_OPTIONS) $(ACCUM_NARROW) $(reduce_c6k3s4_PARAMS) +abort +seed=$(SEED) \
	  > $(BUILD)/msm-reduce/macros/sim.log 2>&1 || (tail -20 $(BUILD)/msm-reduce/macros/sim.log; false)
	grep -E '^reduce: [1-9][0-9]* passed, 0 failed$$' $(BUILD)/msm-reduce/macros/sim.log

# more segments than buckets must stop elaboration of the reducer alone with its own message
test-msm-reduce-segments-check:
	mkdir -p $(BUILD)/msm-reduce/segments
	! $(call LINT_SLANG_TOP,bnt_msm_reduce) -F dv/lint/slang.f $(ACCUM_FILES) -GWINDOW_BITS=4 \
	  -GREDUCE_SEGMENTS=16 > $(BUILD)/msm-reduce/segments/elab.log 2>&1
	grep -E 'REDUCE_SEGMENTS 16 exceeds the 8 buckets' $(BUILD)/msm-reduce/segments/elab.log

# one build of each bench in Verilator, from unknown initial values
ACCUM_VLT_BUILD = $(VERILATOR) --binary --timing --assert -Wno-fatal -O1 --x-assign unique \
  --x-initial unique $(ACCUM_TB_FILES) $(ACCUM_NARROW) -j 2
ACCUM_VLT_RUN_OPTIONS = +verilator+seed+$(SEED) +verilator+rand+reset+2 +seed=$(SEED)

test-msm-sched-verilator:
	mkdir -p $(BUILD)/msm-sched/verilator
	$(ACCUM_VLT_BUILD) dv/msm/accum/tb_msm_sched.sv --top-module tb_msm_sched $(sched_c6k4_PARAMS) \
	  -Mdir $(BUILD)/msm-sched/verilator -o Vtb > $(BUILD)/msm-sched/verilator/build.log 2>&1 || \
	  (tail -20 $(BUILD)/msm-sched/verilator/build.log; false)
	$(BUILD)/msm-sched/verilator/Vtb $(ACCUM_VLT_RUN_OPTIONS) > $(BUILD)/msm-sched/verilator/sim.log \
	  2>&1 || (tail -20 $(BUILD)/msm-sched/verilator/sim.log; false)
	grep -E '^sched: [1-9][0-9]* passed, 0 failed$$' $(BUILD)/msm-sched/verilator/sim.log

test-msm-reduce-verilator:
	mkdir -p $(BUILD)/msm-reduce/verilator
	$(ACCUM_VLT_BUILD) dv/msm/accum/tb_msm_reduce.sv --top-module tb_msm_reduce \
	  $(filter -G%,$(reduce_c6k3s4_PARAMS)) -Mdir $(BUILD)/msm-reduce/verilator -o Vtb \
	  > $(BUILD)/msm-reduce/verilator/build.log 2>&1 || \
	  (tail -20 $(BUILD)/msm-reduce/verilator/build.log; false)
	$(BUILD)/msm-reduce/verilator/Vtb $(ACCUM_VLT_RUN_OPTIONS) +abort \
	  > $(BUILD)/msm-reduce/verilator/sim.log 2>&1 || (tail -20 $(BUILD)/msm-reduce/verilator/sim.log; false)
	grep -E '^reduce: [1-9][0-9]* passed, 0 failed$$' $(BUILD)/msm-reduce/verilator/sim.log

# each unit alone, at the default parameters and at the narrow width
lint-msm-accum: $(addprefix lint-msm-accum-,$(ACCUM_TOPS))

lint-msm-accum-%:
	$(call LINT_VERILATOR_TOP,$*) dv/msm/accum/accum.vlt $(ACCUM_FILES)
	$(call LINT_VERILATOR_TOP,$*) dv/msm/accum/accum.vlt $(ACCUM_FILES) $(ACCUM_NARROW)
	$(call LINT_SLANG_TOP,$*) -F dv/lint/slang.f $(ACCUM_FILES)
	$(call LINT_SLANG_TOP,$*) -F dv/lint/slang.f $(ACCUM_FILES) $(ACCUM_NARROW)

# design rule check of each unit alone, the macros read as black boxes
elab-msm-accum: ELAB_MACROS := dv/lint/macro_ports.sv
elab-msm-accum:
	$(foreach top,$(ACCUM_TOPS),$(call ELAB_LINT_TOP,$(top)) $(ACCUM_FILES) &&) true

MSM_UNIT_TESTS += $(addprefix test-msm-sched-,$(SCHED_BUILDS) verilator macros padd) \
  $(addprefix test-msm-reduce-,$(REDUCE_BUILDS) verilator macros segments-check) \
  $(addprefix test-msm-reduce-padd-,$(REDUCE_PADD_BUILDS))
MSM_LINT += lint-msm-accum
MSM_ELAB += elab-msm-accum

.PHONY: lint-msm-accum elab-msm-accum test-msm-sched-verilator test-msm-reduce-verilator \
  test-msm-sched-macros test-msm-reduce-macros test-msm-reduce-segments-check \
  test-msm-sched-padd
