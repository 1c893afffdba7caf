SHELL := /bin/bash

include tools/tools.mk
include dv/coverage/coverage.mk
include formal/formal.mk
include tools/pnr.mk

BUILD ?= build
PYTHON ?= python3
JOBS ?= $(shell nproc)
SEED ?= 1
CASE_TIMEOUT ?= 900

BLS_P := 256'h73eda753299d7d483339d80809a1d80553bda402fffe5bfeffffffff00000001

# shipped builds of bnt_top
CONFIGS := full narrow mid
full_PARAMS := -GLANES=4 -GLOG_ONCHIP=12 -GFIELD_W=256
narrow_PARAMS := -GLANES=1 -GLOG_ONCHIP=4 -GFIELD_W=16 "-GMODULUS=256'h3001"
mid_PARAMS := -GLANES=2 -GLOG_ONCHIP=6 -GFIELD_W=32 "-GMODULUS=256'h7f000001"

# multiplier widths
MUL_WIDTHS := 16 32 64 256
MUL_MODULUS_16 := 0x3001
MUL_MODULUS_32 := 0x7f000001
MUL_MODULUS_64 := 0x7ffffff900000001
MUL_MODULUS_256 := 0x73eda753299d7d483339d80809a1d80553bda402fffe5bfeffffffff00000001
# multiplier builds of the MSM engine, its base field and its 62-bit test prime, at the MSM
# engine's multiplier latency
MUL_MSM_BUILDS := 384 64q
MUL_MODULUS_384 := 0x1a0111ea397fe69a4b1ba7b6434bacd764774b84f38512bf6730d2a0f6b0f6241eabfffeb153ffffb9feffffffffaaab
MUL_MODULUS_64q := 0x3fffffffffffffc7
MUL_WIDTH_64q := 64
# the MSM engine's multiplier latency is read from its package, and the build stops without it
MSM_MUL_LATENCY := $(shell sed -n 's/^ *localparam int unsigned MSM_MUL_LATENCY = \([0-9][0-9]*\);.*/\1/p' \
  rtl/msm/bnt_msm_pkg.sv)
ifneq ($(words $(MSM_MUL_LATENCY)),1)
$(error MSM_MUL_LATENCY not found once in rtl/msm/bnt_msm_pkg.sv)
endif
MUL_LATENCY_384 := $(MSM_MUL_LATENCY)
MUL_LATENCY_64q := $(MSM_MUL_LATENCY)
# the latency targets of the interface specifications (section Performance), which the multiplier
# bench compares with the latency it measures: at most 36 cycles for the NTT engine's multiplier
# and at most 40 for the MSM engine's
$(foreach build,$(MUL_WIDTHS),$(eval MUL_LATENCY_TARGET_$(build) := 36))
$(foreach build,$(MUL_MSM_BUILDS),$(eval MUL_LATENCY_TARGET_$(build) := 40))
MUL_384_GENERICS := -GFIELD_W=384 "-GMODULUS=384'h$(subst 0x,,$(MUL_MODULUS_384))" \
  -GLATENCY=$(MUL_LATENCY_384)
MUL_FILES := rtl/bnt_pkg.sv -F rtl/mont_mul.f dv/mul/bnt_mont_mul_tb.sv
LANE_FILES := rtl/bnt_pkg.sv -F rtl/mont_mul.f -F rtl/datapath.f dv/lane/tb_lane.sv

# the RAM wrapper maps arrays over 4,096 bits to the register-file macro models, for unit
# benches and for top-level cases whose build sets macros
RAM_MACRO_OPTIONS := +define+BNT_RAM_MACROS -F dv/macros/macros.f

# top-level cases, all when empty, and those run under Verilator as well
TOP_CASES ?=
# Four-step cases of the full build that take over 100 s of CPU each. They leave CI to keep it
# within its half hour on 8 cores, and make test-release runs them before a release.
RELEASE_CASES := fs_full_2p13 fs_full_2p16 fs_coset_full_2p13 fs_l0_full_2p13 \
  fs_sweep_o8_w256_l4 fs_sweep_o12_w256_l4 pw_s3_w256_o12_l4
VERILATOR_CASES ?= sweep_w16_o6_l1 interrupt non_canonical_w16 bad_root_w16 axi_write_error

# ASAP7 slow corner
FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS := \
  $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
ASAP7_MACRO_LIBS := $(wildcard $(ASAP7_LIB)/fakeregfile_*.lib)
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# MSM engine, each part with its own targets in dv/msm/PART/PART.mk, which add them to these lists
MSM_LINT :=
MSM_ELAB :=
MSM_MODEL_TESTS :=
MSM_UNIT_TESTS :=
MSM_TOP_TESTS :=
include $(sort $(wildcard dv/msm/*/*.mk))

REQUIRED_TOOLS := $(SIM_TOOL) $(SYNTH_TOOL) $(VERILATOR) $(SLANG) $(VERIBLE_FORMAT) $(PYTHON) $(CC)

.PHONY: all check check-tools lint lint-format format elab test test-model test-units test-mul test-top test-verilator \
  test-macros test-agen-macros test-release synth synth-ntt synth-mul synth-mul-384 synth-lane synth-msm synth-reduced equiv gls \
  gls-synth synth-msm-reduced gls-msm gls-msm-synth pnr mutants mutants-seek clean

all: lint elab test

# What CI runs. Every step starts at once, and the top-level cases, the mutants and each
# engine's coverage run pools of half of the cores each, so the pool that finishes last still
# has workers for the cores the others leave idle. The NTT engine's coverage, with its thirteen
# builds, finished last on a quarter of the cores.
# Each pool starts its longest runs first. Make hands out its job slots in the order of the
# goals, so the pools and the longest single steps come first, ahead of the many short ones.
TOP_JOBS ?= $(JOBS)
MUTANT_JOBS ?= $(JOBS)
CHECK_SPLIT = TOP_JOBS=$(shell echo $$(( ($(JOBS) + 1) / 2 ))) \
  COVERAGE_JOBS=$(shell echo $$(( ($(JOBS) + 1) / 2 ))) \
  MUTANT_JOBS=$(shell echo $$(( ($(JOBS) + 1) / 2 )))
CHECK_FIRST = mutants coverage test-top $(MSM_TOP_TESTS) lint-msm-padd-steps lint-msm-padd-64 \
  lint-msm-narrow test-model formal

check:
	$(MAKE) $(CHECK_SPLIT) $(CHECK_FIRST) lint elab test formal-sim

check-tools:
	@for tool in $(REQUIRED_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# lint
lint: $(addprefix lint-,$(CONFIGS)) lint-mul-384 lint-header lint-format $(MSM_LINT)

# formatting of the RTL, with the formatter's options in one file
VERIBLE_FORMAT ?= verible-verilog-format
FORMAT_OPTIONS := --flagfile=dv/lint/verible_format.flags
RTL_SOURCES = $(sort $(shell find rtl -name '*.sv'))

lint-format:
	$(VERIBLE_FORMAT) $(FORMAT_OPTIONS) --verify --inplace $(RTL_SOURCES)

format:
	$(VERIBLE_FORMAT) $(FORMAT_OPTIONS) --inplace $(RTL_SOURCES)

lint-header:
	$(CC) -std=c11 -Wall -Wextra -pedantic -Werror -fsyntax-only -x c sw/bnt_regs.h
	$(CC) -std=c11 -Wall -Wextra -pedantic -Werror -fsyntax-only -x c sw/bnt_msm_regs.h

lint-%:
	$(LINT_VERILATOR) dv/lint/bnt_top.vlt -F rtl/bnt.f $($*_PARAMS)
	$(LINT_SLANG) -F dv/lint/slang.f -F rtl/bnt.f $($*_PARAMS)

# the multiplier alone at the MSM engine's width
lint-mul-384:
	$(LINT_VERILATOR_UNIT) --top-module bnt_mont_mul dv/lint/bnt_top.vlt rtl/bnt_pkg.sv \
	  -F rtl/mont_mul.f $(MUL_384_GENERICS)
	$(LINT_SLANG_UNIT) --top bnt_mont_mul -F dv/lint/slang.f rtl/bnt_pkg.sv -F rtl/mont_mul.f \
	  $(MUL_384_GENERICS)

elab: elab-ntt $(MSM_ELAB)

elab-ntt: ELAB_MACROS := dv/lint/macro_ports.sv
elab-ntt:
	$(ELAB_LINT) -F rtl/bnt.f

# tests
test: test-model test-units test-top $(MSM_MODEL_TESTS) $(MSM_TOP_TESTS)

test-model:
	$(PYTHON) -m pytest -q dv/model

test-units: test-mul test-lane test-twiddle test-agen test-dma test-reversal test-macros \
  test-agen-macros $(MSM_UNIT_TESTS)

test-mul: $(addprefix test-mul-,$(MUL_WIDTHS) $(MUL_MSM_BUILDS))

test-mul-%:
	mkdir -p $(BUILD)/mul/$*
	$(PYTHON) dv/mul/mul_vectors.py $(BUILD)/mul/$* --width $(or $(MUL_WIDTH_$*),$*) \
	  --modulus $(MUL_MODULUS_$*) --seed $(SEED)
	$(call SIM_RUN,bnt_mont_mul_tb,bnt_mont_mul,$(SEED)) $(MUL_FILES) \
	  -GFIELD_W=$(or $(MUL_WIDTH_$*),$*) "-GMODULUS=384'h$(subst 0x,,$(MUL_MODULUS_$*))" \
	  $(if $(MUL_LATENCY_$*),-GLATENCY=$(MUL_LATENCY_$*)) -GLATENCY_TARGET=$(MUL_LATENCY_TARGET_$*) \
	  +VECTORS=$(BUILD)/mul/$* \
	  > $(BUILD)/mul/$*/sim.log 2>&1 || (tail -20 $(BUILD)/mul/$*/sim.log; false)
	grep -E '^mont_mul: latency [0-9]+ to [0-9]+ cycles over [1-9][0-9]* products, target at most [0-9]+$$' \
	  $(BUILD)/mul/$*/sim.log
	grep -E '^mont_mul: [1-9][0-9]* passed, 0 failed$$' $(BUILD)/mul/$*/sim.log

test-lane: $(addprefix test-lane-,$(MUL_WIDTHS))

test-lane-%:
	mkdir -p $(BUILD)/lane/$*
	$(PYTHON) dv/lane/lane_vectors.py --width $* --modulus $(MUL_MODULUS_$*) --seed $(SEED) \
	  --out $(BUILD)/lane/$*/vectors.txt
	$(call SIM_RUN,tb_lane,bnt_lane,$(SEED)) $(LANE_FILES) \
	  -GFIELD_W=$* "-GMODULUS=256'h$(subst 0x,,$(MUL_MODULUS_$*))" \
	  +vectors=$(BUILD)/lane/$*/vectors.txt +seed=$(SEED) \
	  > $(BUILD)/lane/$*/sim.log 2>&1 || (tail -20 $(BUILD)/lane/$*/sim.log; false)
	grep -E '^lane test passed, [1-9][0-9]* vectors' $(BUILD)/lane/$*/sim.log

# twiddle unit: width and scratchpad size
TWIDDLE_BUILDS := 16-6 32-8 64-4 256-12
# 2^12-point job at four lanes: 12 stages of 2,048 butterflies
TWIDDLE_STAGE_BUDGET := $(shell echo $$((12 * 2048 / 4)))
TWIDDLE_STAGE_LINE = ^twiddle: stage tables of 2\^12 points built in [0-9]+ to [0-9]+ cycles over [1-9][0-9]* builds, budget $(TWIDDLE_STAGE_BUDGET)$$
test-twiddle: $(addprefix test-twiddle-,$(TWIDDLE_BUILDS))

test-twiddle-%:
	mkdir -p $(BUILD)/twiddle/$*
	$(eval width := $(word 1,$(subst -, ,$*)))
	$(PYTHON) dv/twiddle/twiddle_model.py --field-w $(width) --modulus $(MUL_MODULUS_$(width)) \
	  --log-onchip $(word 2,$(subst -, ,$*)) --seed $(SEED) --out $(BUILD)/twiddle/$*
	$(call SIM_RUN,bnt_twiddle_tb,bnt_twiddle,$(SEED)) rtl/bnt_pkg.sv -F rtl/mont_mul.f \
	  -F rtl/datapath.f -F rtl/twiddle.f dv/twiddle/bnt_twiddle_tb.sv \
	  -GFIELD_W=$(width) "-GMODULUS=256'h$(subst 0x,,$(MUL_MODULUS_$(width)))" \
	  -GLOG_ONCHIP=$(word 2,$(subst -, ,$*)) -GSTAGE_BUDGET=$(or $(TWIDDLE_STAGE_BUDGET),0) \
	  +dir=$(BUILD)/twiddle/$* \
	  > $(BUILD)/twiddle/$*/sim.log 2>&1 || (tail -20 $(BUILD)/twiddle/$*/sim.log; false)
	$(if $(filter %-12,$*),grep -E '$(TWIDDLE_STAGE_LINE)' $(BUILD)/twiddle/$*/sim.log)
	grep -E '^twiddle: [1-9][0-9]* passed, 0 failed$$' $(BUILD)/twiddle/$*/sim.log

# address generator, scratchpad and lanes: lanes, width, scratchpad size
AGEN_BUILDS := 1-16-6 2-32-6 4-16-6 4-256-5
test-agen: $(addprefix test-agen-,$(AGEN_BUILDS)) test-agen-perf

# schedule length of 2^12-element jobs with four lanes, in cycles above one group per cycle
# plus the lane latency
AGEN_PERF_SLACK := 16

test-agen-perf:
	mkdir -p $(BUILD)/agen/perf
	$(PYTHON) dv/agen/agen_vectors.py --width 16 --modulus $(MUL_MODULUS_16) --log-n 12 --perf \
	  --seed $(SEED) --out $(BUILD)/agen/perf/jobs.txt
	$(call SIM_RUN,tb_agen,bnt_agen bnt_spad bnt_lane,$(SEED)) -F dv/agen/tb_agen.f \
	  -GLANES=4 -GFIELD_W=16 -GLOG_ONCHIP=12 "-GMODULUS=256'h$(subst 0x,,$(MUL_MODULUS_16))" \
	  +jobs=$(BUILD)/agen/perf/jobs.txt +seed=$(SEED) +perf_slack=$(AGEN_PERF_SLACK) \
	  > $(BUILD)/agen/perf/sim.log 2>&1 || (tail -20 $(BUILD)/agen/perf/sim.log; false)
	grep -E '^perf: ' $(BUILD)/agen/perf/sim.log
	grep -E '^agen test passed: [1-9][0-9]* jobs' $(BUILD)/agen/perf/sim.log

test-agen-%:
	mkdir -p $(BUILD)/agen/$*
	$(eval words := $(subst -, ,$*))
	$(PYTHON) dv/agen/agen_vectors.py --width $(word 2,$(words)) \
	  --modulus $(MUL_MODULUS_$(word 2,$(words))) \
	  --log-n $(shell seq 1 $(word 3,$(words))) --seed $(SEED) --out $(BUILD)/agen/$*/jobs.txt
	$(call SIM_RUN,tb_agen,bnt_agen bnt_spad bnt_lane,$(SEED)) -F dv/agen/tb_agen.f \
	  -GLANES=$(word 1,$(words)) -GFIELD_W=$(word 2,$(words)) -GLOG_ONCHIP=$(word 3,$(words)) \
	  "-GMODULUS=256'h$(subst 0x,,$(MUL_MODULUS_$(word 2,$(words))))" \
	  +jobs=$(BUILD)/agen/$*/jobs.txt +seed=$(SEED) \
	  > $(BUILD)/agen/$*/sim.log 2>&1 || (tail -20 $(BUILD)/agen/$*/sim.log; false)
	grep -E '^agen test passed: [1-9][0-9]* jobs' $(BUILD)/agen/$*/sim.log

# The scratchpad in the register-file macro models: lanes, width, scratchpad size. To keep the
# run time short, only jobs of the scratchpad's size run, which reach every row and column of
# the macros, and of a few kinds.
AGEN_MACRO_BUILDS := 4-256-8 2-32-11
AGEN_MACRO_KINDS := dif dit_inverse_coset pointwise batch_dif_pre_post batch_coset_dif_post
test-agen-macros: $(addprefix test-agen-macros-,$(AGEN_MACRO_BUILDS))

test-agen-macros-%:
	mkdir -p $(BUILD)/agen-macros/$*
	$(eval words := $(subst -, ,$*))
	$(PYTHON) dv/agen/agen_vectors.py --width $(word 2,$(words)) \
	  --modulus $(MUL_MODULUS_$(word 2,$(words))) \
	  --log-n $(word 3,$(words)) --kinds $(AGEN_MACRO_KINDS) --seed $(SEED) \
	  --out $(BUILD)/agen-macros/$*/jobs.txt
	$(call SIM_RUN,tb_agen,bnt_agen bnt_spad bnt_lane,$(SEED)) -F dv/agen/tb_agen_macros.f \
	  $(RAM_MACRO_OPTIONS) \
	  -GLANES=$(word 1,$(words)) -GFIELD_W=$(word 2,$(words)) -GLOG_ONCHIP=$(word 3,$(words)) \
	  "-GMODULUS=256'h$(subst 0x,,$(MUL_MODULUS_$(word 2,$(words))))" \
	  +jobs=$(BUILD)/agen-macros/$*/jobs.txt +seed=$(SEED) \
	  > $(BUILD)/agen-macros/$*/sim.log 2>&1 || (tail -20 $(BUILD)/agen-macros/$*/sim.log; false)
	grep -E '^agen test passed: [1-9][0-9]* jobs' $(BUILD)/agen-macros/$*/sim.log

# register-file macro models alone, in four states so that a read of the address being
# written shows as unknown
test-macros:
	mkdir -p $(BUILD)/macros
	$(call SIM_PLAIN,tb_macros,$(SEED)) -F dv/macros/macros.f dv/macros/tb_macros.sv \
	  > $(BUILD)/macros/sim.log 2>&1 || (tail -20 $(BUILD)/macros/sim.log; false)
	grep -E '^macros: [1-9][0-9]* passed, 0 failed$$' $(BUILD)/macros/sim.log

# dma: field width
DMA_WIDTHS := 16 256
test-dma: $(addprefix test-dma-,$(DMA_WIDTHS))

test-dma-%:
	mkdir -p $(BUILD)/dma/$*
	$(call SIM_RUN,bnt_dma_tb,bnt_dma_rd bnt_dma_wr,$(SEED)) -F dv/dma/tb.f \
	  -GFIELD_W=$* "-GMODULUS=256'h$(subst 0x,,$(MUL_MODULUS_$*))" \
	  > $(BUILD)/dma/$*/sim.log 2>&1 || (tail -20 $(BUILD)/dma/$*/sim.log; false)
	grep -E '^dma test passed, [1-9][0-9]* loads' $(BUILD)/dma/$*/sim.log

# bit-reversal pass with the dma units and the scratchpad: scratchpad size, and a rate run at
# 2^14 elements with a 2^12-element scratchpad
REVERSAL_BUILDS := 4 5 6 7 8
REVERSAL_SIM = $(call SIM_RUN,bnt_reversal_tb,bnt_seq_bitrev bnt_dma_rd bnt_dma_wr,$(SEED)) \
  -F dv/reversal/tb.f
test-reversal: $(addprefix test-reversal-,$(REVERSAL_BUILDS)) test-reversal-rate

test-reversal-rate:
	mkdir -p $(BUILD)/reversal/rate
	$(REVERSAL_SIM) -GLOG_ONCHIP=12 -GRATE_LOG_N=14 +rate \
	  > $(BUILD)/reversal/rate/sim.log 2>&1 || (tail -20 $(BUILD)/reversal/rate/sim.log; false)
	grep -E '^perf: ' $(BUILD)/reversal/rate/sim.log
	grep -E '^reversal test passed, [1-9][0-9]* jobs' $(BUILD)/reversal/rate/sim.log

test-reversal-%:
	mkdir -p $(BUILD)/reversal/$*
	$(REVERSAL_SIM) -GLOG_ONCHIP=$* > $(BUILD)/reversal/$*/sim.log 2>&1 || \
	  (tail -20 $(BUILD)/reversal/$*/sim.log; false)
	grep -E '^reversal test passed, [1-9][0-9]* jobs' $(BUILD)/reversal/$*/sim.log

test-top:
	$(PYTHON) dv/run_top.py --out $(BUILD)/top --jobs $(TOP_JOBS) --seed $(SEED) \
	  --timeout $(CASE_TIMEOUT) --build "$(TOP_SIM_BUILD)" --run "$(TOP_SIM_RUN)" \
	  --macro-options "$(RAM_MACRO_OPTIONS)" $(if $(TOP_CASES),--only $(TOP_CASES),--skip $(RELEASE_CASES))

# before a release, beside formal-long and the long runs
test-release:
	$(PYTHON) dv/run_top.py --out $(BUILD)/release --jobs $(JOBS) --seed $(SEED) \
	  --timeout $(CASE_TIMEOUT) --build "$(TOP_SIM_BUILD)" --run "$(TOP_SIM_RUN)" \
	  --macro-options "$(RAM_MACRO_OPTIONS)" --only $(RELEASE_CASES)

# the coverage builds serve here too, so a run after coverage builds nothing
test-verilator:
	$(PYTHON) dv/run_top.py --out $(BUILD)/top-verilator --builds $(COVERAGE_OUT)/builds \
	  --jobs $(JOBS) --seed $(SEED) --timeout $(CASE_TIMEOUT) --build "$(COVERAGE_VLT_BUILD)" \
	  --run "$(COVERAGE_VLT_RUN)" --macro-options "$(RAM_MACRO_OPTIONS)" --only $(VERILATOR_CASES)

# synthesis of both engines at full size, slow corner
synth: synth-ntt synth-msm

synth-ntt: export SYNTH_TOP := bnt_top
synth-ntt: export SYNTH_FILES := rtl/bnt.f
synth-ntt: export SYNTH_SDC := syn/bnt_top.sdc
synth-ntt: export SYNTH_OUT := $(BUILD)/synth/bnt_top
synth-mul: export SYNTH_TOP := bnt_mont_mul
synth-mul: export SYNTH_FILES := $(BUILD)/synth/mont_mul.f
synth-mul: export SYNTH_SDC := syn/bnt_mont_mul.sdc
synth-mul: export SYNTH_OUT := $(BUILD)/synth/bnt_mont_mul
synth-mul-384: export SYNTH_TOP := bnt_mont_mul
synth-mul-384: export SYNTH_FILES := $(BUILD)/synth/mont_mul.f
synth-mul-384: export SYNTH_SDC := syn/bnt_mont_mul.sdc
synth-mul-384: export SYNTH_OUT := $(BUILD)/synth/bnt_mont_mul_384
synth-mul-384: export SYNTH_PARAMS := FIELD_W=384 MODULUS=384'h$(subst 0x,,$(MUL_MODULUS_384)) \
  LATENCY=$(MUL_LATENCY_384)
# the timing model of the multiplier at its boundary, for the MSM engine's top level
MSM_MUL_MODEL := $(BUILD)/synth/bnt_mont_mul_384/bnt_mont_mul.lib
synth-mul-384: export SYNTH_MODEL := $(MSM_MUL_MODEL)
synth-lane: export SYNTH_TOP := bnt_lane
synth-lane: export SYNTH_FILES := $(BUILD)/synth/lane.f
synth-lane: export SYNTH_SDC := syn/bnt_lane.sdc
synth-lane: export SYNTH_OUT := $(BUILD)/synth/bnt_lane
synth-ntt synth-mul synth-mul-384 synth-lane: export SYNTH_LIBS := $(ASAP7_SLOW_LIBS)
synth-ntt synth-mul synth-mul-384 synth-lane: export SYNTH_MACRO_LIBS := $(ASAP7_MACRO_LIBS)
synth-ntt synth-mul synth-mul-384 synth-lane: export SYNTH_DONT_USE := $(ASAP7_DONT_USE)
synth-ntt synth-mul synth-mul-384 synth-lane: export SYNTH_THREADS := $(JOBS)

synth-ntt:
	mkdir -p $(SYNTH_OUT)
	$(SYNTH) 2>&1 | tee $(SYNTH_OUT)/synth.log; exit $${PIPESTATUS[0]}

synth-mul synth-mul-384:
	mkdir -p $(SYNTH_OUT)
	printf '%s\n' '$(CURDIR)/rtl/bnt_pkg.sv' '-F $(CURDIR)/rtl/mont_mul.f' > $(SYNTH_FILES)
	$(SYNTH) 2>&1 | tee $(SYNTH_OUT)/synth.log; exit $${PIPESTATUS[0]}

synth-lane:
	mkdir -p $(SYNTH_OUT)
	printf '%s\n' '$(CURDIR)/rtl/bnt_pkg.sv' '-F $(CURDIR)/rtl/mont_mul.f' \
	  $(addprefix $(CURDIR)/rtl/lane/,bnt_lane_delay.sv bnt_lane_addsub.sv bnt_lane.sv) > $(SYNTH_FILES)
	$(SYNTH) 2>&1 | tee $(SYNTH_OUT)/synth.log; exit $${PIPESTATUS[0]}

# The MSM engine at full width: the twelve 384-bit multipliers of its adder would make the flat
# design millions of cells, so the multiplier is synthesized once by synth-mul-384, and the rest
# of the top level takes it as a black box timed by that run's model of its registered boundary.
MSM_SYNTH_OUT := $(BUILD)/synth/bnt_msm_top
# endpoints within this slack in ps are listed by unit
MSM_REPORT_SLACK ?= 100

synth-msm: private export SYNTH_TOP := bnt_msm_top
synth-msm: private export SYNTH_FILES := rtl/msm.f
synth-msm: private export SYNTH_SDC := syn/bnt_msm_top.sdc
synth-msm: private export SYNTH_OUT := $(MSM_SYNTH_OUT)
synth-msm: private export SYNTH_DEFINES := BNT_RAM_MACROS
synth-msm: private export SYNTH_BLACKBOXES := bnt_mont_mul
synth-msm: private export SYNTH_LIBS := $(ASAP7_SLOW_LIBS)
synth-msm: private export SYNTH_MACRO_LIBS := $(ASAP7_MACRO_LIBS) $(MSM_MUL_MODEL)
synth-msm: private export SYNTH_DONT_USE := $(ASAP7_DONT_USE)
synth-msm: private export SYNTH_THREADS := $(JOBS)
synth-msm: private export SYNTH_ENDPOINT_SLACK := $(MSM_REPORT_SLACK)
# the report is written before the slack is judged, so that a miss is reported in full
synth-msm: private export SYNTH_SLACK_CHECK := 0

$(MSM_MUL_MODEL): rtl/bnt_pkg.sv rtl/msm/bnt_msm_pkg.sv rtl/mont_mul.f $(wildcard rtl/mul/*.sv) rtl/common/bnt_prefix_adder.sv \
  syn/bnt_mont_mul.sdc tools/synth.tcl
	$(MAKE) synth-mul-384

synth-msm: $(MSM_MUL_MODEL)
	mkdir -p $(SYNTH_OUT)
	$(SYNTH) 2>&1 | tee $(SYNTH_OUT)/synth.log; exit $${PIPESTATUS[0]}
	$(SYNTH_REPORT) --out $(SYNTH_OUT) --top $(SYNTH_TOP) --slack $(MSM_REPORT_SLACK) \
	  --box bnt_mont_mul=$(BUILD)/synth/bnt_mont_mul_384 \
	  > $(SYNTH_OUT)/report.txt
	cat $(SYNTH_OUT)/report.txt
	awk '{ if ($$1 < 0) { print "synth-msm: worst setup slack " $$1 " ps, the clock is missed"; exit 1 } }' \
	  $(SYNTH_OUT)/slack.txt

MUTANT_ARGS = --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) --sim-run "$(TOP_SIM_RUN)" \
  --msm-sim-run "$(MSM_TOP_SIM_RUN)" --compile-error '$(SIM_COMPILE_ERROR)'

# reduced top level of the layout, synthesized alone for the gate-level runs
REDUCED_PARAMS := LANES=1 LOG_ONCHIP=10 FIELD_W=64 MODULUS=256'h7ffffff900000001
REDUCED_NETLIST := $(BUILD)/synth/bnt_top_reduced/bnt_top.v

synth-reduced: export SYNTH_TOP := bnt_top
synth-reduced: export SYNTH_FILES := rtl/bnt.f
synth-reduced: export SYNTH_SDC := syn/bnt_top.sdc
synth-reduced: export SYNTH_OUT := $(BUILD)/synth/bnt_top_reduced
synth-reduced: export SYNTH_PARAMS := $(REDUCED_PARAMS)
synth-reduced: export SYNTH_LIBS := $(ASAP7_SLOW_LIBS)
synth-reduced: export SYNTH_MACRO_LIBS := $(ASAP7_MACRO_LIBS)
synth-reduced: export SYNTH_DONT_USE := $(ASAP7_DONT_USE)
synth-reduced: export SYNTH_THREADS := $(JOBS)

# timing of the reduced build is judged after layout, so a missed clock here only warns
synth-reduced: export SYNTH_SLACK_CHECK := 0

synth-reduced:
	mkdir -p $(SYNTH_OUT)
	$(SYNTH) 2>&1 | tee $(SYNTH_OUT)/synth.log; exit $${PIPESTATUS[0]}

# routed netlists of the layout flow, one flow folder per block
PNR_BUILD ?= $(BUILD)/pnr
routed_netlist = $(wildcard $(PNR_BUILD)/$(1)/results/asap7/*/base/6_final.v)

# equivalence of each routed block with its rtl, each block described by its layout settings as
# the layout flow synthesizes it
EQUIV_BLOCKS := $(PNR_BLOCKS)
EQUIV_THREADS ?= 3
EQUIV_BUDGET_S ?= 3600

# every block is tried, and the target fails if any of them is not proved
equiv:
	@failed=""; \
	for block in $(EQUIV_BLOCKS); do \
	  $(MAKE) --no-print-directory equiv-$$block || failed="$$failed $$block"; \
	done; \
	if [ -n "$$failed" ]; then echo "equiv: not proved:$$failed"; exit 1; fi; \
	echo "equiv: all $(words $(EQUIV_BLOCKS)) blocks proved"

equiv-%:
	@test "$(words $(call routed_netlist,$*))" = 1 || \
	  { echo "equiv: $*: no single routed netlist under $(PNR_BUILD)/$*"; exit 1; }
	mkdir -p $(BUILD)/equiv/$*
	SYNTH_TOP=$(call PNR_TOP,$*) SYNTH_FILES=$(call PNR_FILES,$*) SYNTH_SDC=$(call PNR_SDC,$*) \
	  SYNTH_PARAMS="$(call PNR_PARAMS,$*)" \
	  SYNTH_LIBS="$(ASAP7_SLOW_LIBS)" SYNTH_MACRO_LIBS="$(ASAP7_MACRO_LIBS)" \
	  SYNTH_DONT_USE="$(ASAP7_DONT_USE)" EQUIV_THREADS=$(EQUIV_THREADS) \
	  EQUIV_BUDGET_S=$(EQUIV_BUDGET_S) \
	  $(EQUIV) $(call routed_netlist,$*) $(BUILD)/equiv/$* 2>&1 | tee $(BUILD)/equiv/$*.log; \
	  exit $${PIPESTATUS[0]}

# gate-level runs of the reduced top level from unknown values, on the routed netlist, or on
# the synthesized one with gls-synth
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_CASES := dv/tests/cases/gls
GLS_JOBS ?= 3
GLS_ONLY ?=
GLS_RUN = $(PYTHON) dv/run_top.py --cases $(GLS_CASES) --jobs $(GLS_JOBS) --seed $(SEED) \
  --timeout $(GLS_TIMEOUT) --run "$(GLS_SIM_RUN)" $(if $(GLS_ONLY),--only $(GLS_ONLY))
GLS_TIMEOUT ?= 7200

gls: GLS_NETLIST = $(call routed_netlist,bnt_top)
gls:
	@test "$(words $(GLS_NETLIST))" = 1 || \
	  { echo "gls: no single routed netlist under $(PNR_BUILD)/bnt_top"; exit 1; }
	$(GLS_RUN) --out $(BUILD)/gls/routed

gls-synth: GLS_NETLIST = $(REDUCED_NETLIST)
gls-synth: $(REDUCED_NETLIST)
	$(GLS_RUN) --out $(BUILD)/gls/synth

$(REDUCED_NETLIST): $(shell find rtl -name '*.sv' -o -name '*.f') syn/bnt_top.sdc tools/synth.tcl
	$(MAKE) synth-reduced

# The MSM engine's reduced top level, synthesized with its layout settings, so that the netlist
# equals the layout's input. Its cases run on that netlist with gls-msm-synth, and on the
# routed netlist with gls-msm.
MSM_REDUCED_NETLIST := $(BUILD)/synth/bnt_msm_top_reduced/bnt_msm_top.v
MSM_GLS_CASES := dv/msm/tests/cases/gls
MSM_GLS_RUN = $(MSM_TOP_RUN) --cases $(MSM_GLS_CASES) --jobs $(GLS_JOBS) --timeout $(GLS_TIMEOUT) \
  --run "$(MSM_GLS_SIM_RUN)" $(if $(GLS_ONLY),--only $(GLS_ONLY))

synth-msm-reduced: export SYNTH_TOP = $(call PNR_TOP,bnt_msm_top)
synth-msm-reduced: export SYNTH_FILES = $(call PNR_FILES,bnt_msm_top)
synth-msm-reduced: export SYNTH_SDC = $(call PNR_SDC,bnt_msm_top)
synth-msm-reduced: export SYNTH_PARAMS = $(call PNR_PARAMS,bnt_msm_top)
synth-msm-reduced: export SYNTH_OUT := $(BUILD)/synth/bnt_msm_top_reduced
synth-msm-reduced: export SYNTH_LIBS := $(ASAP7_SLOW_LIBS)
synth-msm-reduced: export SYNTH_MACRO_LIBS := $(ASAP7_MACRO_LIBS)
synth-msm-reduced: export SYNTH_DONT_USE := $(ASAP7_DONT_USE)
synth-msm-reduced: export SYNTH_THREADS := $(JOBS)
synth-msm-reduced: export SYNTH_SLACK_CHECK := 0

synth-msm-reduced:
	mkdir -p $(SYNTH_OUT)
	$(SYNTH) 2>&1 | tee $(SYNTH_OUT)/synth.log; exit $${PIPESTATUS[0]}

gls-msm: GLS_NETLIST = $(call routed_netlist,bnt_msm_top)
gls-msm:
	@test "$(words $(GLS_NETLIST))" = 1 || \
	  { echo "gls: no single routed netlist under $(PNR_BUILD)/bnt_msm_top"; exit 1; }
	$(MSM_GLS_RUN) --out $(BUILD)/gls/msm-routed

gls-msm-synth: GLS_NETLIST = $(MSM_REDUCED_NETLIST)
gls-msm-synth: $(MSM_REDUCED_NETLIST)
	$(MSM_GLS_RUN) --out $(BUILD)/gls/msm-synth

$(MSM_REDUCED_NETLIST): $(shell find rtl -name '*.sv' -o -name '*.f') syn/bnt_msm_top.sdc \
  syn/pnr/bnt_msm_top/config.mk tools/synth.tcl
	$(MAKE) synth-msm-reduced

# The release check of the layouts: every block laid out and judged at both corners, each
# routed netlist proved equal to its RTL, and the gate-level cases of both reduced top levels on
# their synthesized and routed netlists. Every step runs, and the target fails if any failed.
PNR_CHECKS := pnr-report equiv gls-synth gls-msm-synth gls gls-msm

pnr: $(addprefix pnr-layout-,$(PNR_BLOCKS))
	@failed=""; \
	for check in $(PNR_CHECKS); do \
	  $(MAKE) --no-print-directory $$check || failed="$$failed $$check"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi; \
	echo "pnr: $(words $(PNR_BLOCKS)) blocks met timing and routed clean, proved equal to their RTL, and passed the gate-level cases"

mutants:
	$(PYTHON) mutants/mutants.py run $(MUTANT_ARGS)

# fill in the test of every row drawn without one
mutants-seek:
	$(PYTHON) mutants/mutants.py seek $(MUTANT_ARGS)

# long runs, not part of check, in the simulator or, with LONG_SIM=verilator, on a threaded
# Verilator build of the same testbench
LONG_TIMEOUT ?= 259200
LONG_SIM ?= sim
LONG_OUT ?= $(BUILD)/long
LONG_PROGRESS ?= 1000000
LONG_JOBS ?= 1
LONG_BUILD_sim = $(TOP_SIM_BUILD)
LONG_RUN_sim = $(TOP_SIM_RUN)
LONG_BUILD_verilator = $(TOP_VLT_LONG_BUILD)
LONG_RUN_verilator = $(TOP_VLT_LONG_RUN)
LONG_OUT_FOLDER =
LONG_GEN_OPTIONS =
LONG_RUN = $(PYTHON) dv/run_top.py --cases dv/tests/cases/long --out $(LONG_OUT)$(LONG_OUT_FOLDER) --jobs $(LONG_JOBS) \
  --seed $(SEED) --timeout $(LONG_TIMEOUT) --gen "$(PYTHON) dv/model/long_case.py $(LONG_GEN_OPTIONS) {case} {out}" \
  --build "$(LONG_BUILD_$(LONG_SIM))" --run "$(LONG_RUN_$(LONG_SIM)) +progress=$(LONG_PROGRESS)"

.PHONY: test-long-2p24 test-long-2p24-w64 test-long-2p20-w256 test-long-2p21-coset test-long-2p20-coset-perf \
  test-long-2p24-coset-l0-w64 test-long-2p24-coset-l0-w64-inverse test-long-2p24-coset-l0-w64-forward \
  test-long-2p16-coset-l0-w64 test-long-3pass

test-long-2p24:
	$(LONG_RUN) --max-cycles 1000000000 --only long_2p24

test-long-2p24-w64:
	$(LONG_RUN) --max-cycles 1000000000 --only long_2p24_w64

test-long-2p20-w256:
	$(LONG_RUN) --max-cycles 100000000 --only long_2p20_w256

test-long-2p21-coset:
	$(LONG_RUN) --max-cycles 100000000 --only long_2p21_coset_w32

test-long-2p20-coset-perf:
	$(LONG_RUN) --max-cycles 50000000 --only long_2p20_coset_perf_w32

test-long-2p24-coset-l0-w64:
	$(LONG_RUN) --max-cycles 1000000000 --only long_2p24_coset_l0_w64

# The two jobs of test-long-2p24-coset-l0-w64 as two runs that can go at once, each in its own
# folder and on LONG_THREADS threads. Both are checked against the inverse transform of the
# seeded source computed by dv/model/ntt_inverse.c.
NTT_INVERSE := $(BUILD)/model/ntt_inverse
LONG_THREADS ?= 2
LONG_HALVES := test-long-2p24-coset-l0-w64-inverse test-long-2p24-coset-l0-w64-forward

$(NTT_INVERSE): dv/model/ntt_inverse.c
	mkdir -p $(dir $@)
	$(CC) -std=gnu11 -O2 -Wall -Wextra -o $@ $<

$(LONG_HALVES): $(NTT_INVERSE)
$(LONG_HALVES): LONG_GEN_OPTIONS = --reference $(NTT_INVERSE)
$(LONG_HALVES): TOP_SIM_THREADS = $(LONG_THREADS)
$(LONG_HALVES): VLT_THREADS = $(LONG_THREADS)
test-long-2p24-coset-l0-w64-inverse: LONG_OUT_FOLDER = /2p24-coset-inverse
test-long-2p24-coset-l0-w64-forward: LONG_OUT_FOLDER = /2p24-coset-forward

test-long-2p24-coset-l0-w64-inverse:
	$(LONG_RUN) --max-cycles 500000000 --only long_2p24_coset_l0_w64_inverse

test-long-2p24-coset-l0-w64-forward:
	$(LONG_RUN) --max-cycles 500000000 --only long_2p24_coset_l0_w64_forward

# the same kind of job at 2^16 points and LOG_ONCHIP 8, which ends in minutes
test-long-2p16-coset-l0-w64:
	$(LONG_RUN) --max-cycles 50000000 --only long_2p16_coset_l0_w64_o8

LONG_3PASS_CASES := long_2p20_o11_w32 long_2p20_l0_o11_w32 long_2p20_coset_o11_w32 long_2p22_l0_o12_w32 \
  long_2p22_coset_o12_w32

test-long-3pass:
	$(LONG_RUN) --max-cycles 400000000 --only $(LONG_3PASS_CASES)

clean:
	rm -rf $(BUILD)
