SHELL := /bin/bash

include tools/tools.mk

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
MUL_FILES := rtl/bnt_pkg.sv -F rtl/mont_mul.f dv/mul/bnt_mont_mul_tb.sv
LANE_FILES := rtl/bnt_pkg.sv -F rtl/mont_mul.f rtl/lane/bnt_lane_delay.sv \
  rtl/lane/bnt_lane_addsub.sv rtl/lane/bnt_lane.sv dv/lane/tb_lane.sv

# top-level cases, all when empty, and those run under Verilator as well
TOP_CASES ?=
VERILATOR_CASES ?=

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

REQUIRED_TOOLS := $(SIM_TOOL) $(SYNTH_TOOL) $(VERILATOR) $(SLANG) $(PYTHON) $(CC)

.PHONY: all check-tools lint elab test test-model test-units test-mul test-top test-verilator \
  synth synth-mul mutants clean

all: lint elab test

check-tools:
	@for tool in $(REQUIRED_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# lint
lint: $(addprefix lint-,$(CONFIGS)) lint-header

lint-header:
	$(CC) -std=c11 -Wall -Wextra -pedantic -Werror -fsyntax-only -x c sw/bnt_regs.h

lint-%:
	$(LINT_VERILATOR) dv/lint/bnt_top.vlt -F rtl/bnt.f $($*_PARAMS)
	$(LINT_SLANG) -F dv/lint/slang.f -F rtl/bnt.f $($*_PARAMS)

elab: ELAB_MACROS := dv/lint/macro_ports.sv
elab:
	$(ELAB_LINT) -F rtl/bnt.f

# tests
test: test-model test-units test-top

test-model:
	$(PYTHON) -m pytest -q dv/model

test-units: test-mul test-lane

test-mul: $(addprefix test-mul-,$(MUL_WIDTHS))

test-mul-%:
	mkdir -p $(BUILD)/mul/$*
	$(PYTHON) dv/mul/mul_vectors.py $(BUILD)/mul/$* --width $* --modulus $(MUL_MODULUS_$*) --seed $(SEED)
	$(call SIM_RUN,bnt_mont_mul_tb,bnt_mont_mul,$(SEED)) $(MUL_FILES) \
	  -GFIELD_W=$* "-GMODULUS=256'h$(subst 0x,,$(MUL_MODULUS_$*))" +VECTORS=$(BUILD)/mul/$* \
	  > $(BUILD)/mul/$*/sim.log 2>&1 || (tail -20 $(BUILD)/mul/$*/sim.log; false)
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

test-top:
	$(PYTHON) dv/run_top.py --out $(BUILD)/top --jobs $(JOBS) --seed $(SEED) \
	  --timeout $(CASE_TIMEOUT) --build "$(TOP_SIM_BUILD)" --run "$(TOP_SIM_RUN)" \
	  $(if $(TOP_CASES),--only $(TOP_CASES))

test-verilator:
	$(PYTHON) dv/run_top.py --out $(BUILD)/top-verilator --jobs $(JOBS) --seed $(SEED) \
	  --timeout $(CASE_TIMEOUT) --build "$(TOP_VLT_BUILD)" --run "$(TOP_VLT_RUN)" \
	  --only $(VERILATOR_CASES)

# synthesis, full size, slow corner
synth: export SYNTH_TOP := bnt_top
synth: export SYNTH_FILES := rtl/bnt.f
synth: export SYNTH_SDC := syn/bnt_top.sdc
synth: export SYNTH_OUT := $(BUILD)/synth/bnt_top
synth-mul: export SYNTH_TOP := bnt_mont_mul
synth-mul: export SYNTH_FILES := $(BUILD)/synth/mont_mul.f
synth-mul: export SYNTH_SDC := syn/bnt_mont_mul.sdc
synth-mul: export SYNTH_OUT := $(BUILD)/synth/bnt_mont_mul
synth synth-mul: export SYNTH_LIBS := $(ASAP7_SLOW_LIBS)
synth synth-mul: export SYNTH_MACRO_LIBS := $(ASAP7_MACRO_LIBS)
synth synth-mul: export SYNTH_DONT_USE := $(ASAP7_DONT_USE)
synth synth-mul: export SYNTH_THREADS := $(JOBS)

synth:
	mkdir -p $(SYNTH_OUT)
	$(SYNTH) 2>&1 | tee $(SYNTH_OUT)/synth.log; exit $${PIPESTATUS[0]}

synth-mul:
	mkdir -p $(SYNTH_OUT)
	printf '%s\n' '$(CURDIR)/rtl/bnt_pkg.sv' '-F $(CURDIR)/rtl/mont_mul.f' > $(SYNTH_FILES)
	$(SYNTH) 2>&1 | tee $(SYNTH_OUT)/synth.log; exit $${PIPESTATUS[0]}

mutants:
	$(PYTHON) mutants/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS)

clean:
	rm -rf $(BUILD)
