# MSM engine: dma, loader and recoder

MSM_STREAM_RTL := rtl/bnt_pkg.sv rtl/common/bnt_ram_1r1w.sv rtl/common/bnt_fifo.sv \
  rtl/msm/bnt_msm_pkg.sv -F rtl/msm/stream.f
MSM_STREAM_BLS_Q := 384'h1a0111ea397fe69a4b1ba7b6434bacd764774b84f38512bf6730d2a0f6b0f6241eabfffeb153ffffb9feffffffffaaab
MSM_STREAM_BLS_R := 256'h73eda753299d7d483339d80809a1d80553bda402fffe5bfeffffffff00000001
MSM_STREAM_TEST_Q := 384'h3fffffffffffffc7

# dma and loader against the memory model: narrow, full width, narrow in the macro models
MSM_STREAM_BUILDS := 64 384 64-macros
msm_stream_64_PARAMS := -GFIELD_W=64 "-GMODULUS=$(MSM_STREAM_TEST_Q)" "-GSCALAR_MODULUS=256'hfff1"
msm_stream_384_PARAMS := -GFIELD_W=384 "-GMODULUS=$(MSM_STREAM_BLS_Q)" \
  "-GSCALAR_MODULUS=$(MSM_STREAM_BLS_R)"
msm_stream_64-macros_PARAMS := $(msm_stream_64_PARAMS) $(RAM_MACRO_OPTIONS)

test-msm-stream: $(addprefix test-msm-stream-,$(MSM_STREAM_BUILDS))

test-msm-stream-%:
	mkdir -p $(BUILD)/msm/stream/$*
	$(call SIM_RUN,bnt_msm_stream_tb,bnt_msm_dma bnt_msm_loader bnt_fifo bnt_ram_1r1w,$(SEED)) $(MSM_STREAM_RTL) \
	  -f dv/msm/stream/stream_tb.f $(msm_stream_$*_PARAMS) +seed=$(SEED) \
	  > $(BUILD)/msm/stream/$*/sim.log 2>&1 || (tail -20 $(BUILD)/msm/stream/$*/sim.log; false)
	grep -E '^perf: ' $(BUILD)/msm/stream/$*/sim.log
	grep -E '^stream test passed, [1-9][0-9]* checks$$' $(BUILD)/msm/stream/$*/sim.log

# the same bench under Verilator, outside CI because its build takes most of a minute
test-msm-stream-verilator:
	mkdir -p $(BUILD)/msm/stream/verilator
	$(VERILATOR) --binary --timing --assert -Wno-fatal -O1 --x-assign unique --x-initial unique \
	  $(MSM_STREAM_RTL) -f dv/msm/stream/stream_tb.f --top-module bnt_msm_stream_tb \
	  -Mdir $(BUILD)/msm/stream/verilator -o Vtb -j 2 > $(BUILD)/msm/stream/verilator/build.log 2>&1 || \
	  (tail -20 $(BUILD)/msm/stream/verilator/build.log; false)
	$(BUILD)/msm/stream/verilator/Vtb +verilator+seed+$(SEED) +verilator+rand+reset+2 +seed=$(SEED) \
	  > $(BUILD)/msm/stream/verilator/sim.log 2>&1 || (tail -20 $(BUILD)/msm/stream/verilator/sim.log; false)
	grep -E '^stream test passed, [1-9][0-9]* checks$$' $(BUILD)/msm/stream/verilator/sim.log

# recoder against the Method: window bits, windows per pass, scalar modulus
MSM_RECODER_BUILDS := 4-1-fff1 5-3-1fffffd9 7-3-r 10-4-r 12-2-r 4-4-r
msm_recoder_modulus = $(if $(filter r,$(1)),$(subst 256'h,0x,$(MSM_STREAM_BLS_R)),0x$(1))

test-msm-recoder: $(addprefix test-msm-recoder-,$(MSM_RECODER_BUILDS))

test-msm-recoder-%:
	mkdir -p $(BUILD)/msm/recoder/$*
	$(eval words := $(subst -, ,$*))
	$(eval modulus := $(call msm_recoder_modulus,$(word 3,$(words))))
	$(PYTHON) dv/msm/stream/recoder_vectors.py --window-bits $(word 1,$(words)) \
	  --windows-per-pass $(word 2,$(words)) --scalar-modulus $(modulus) --seed $(SEED) \
	  --out $(BUILD)/msm/recoder/$*
	$(call SIM_RUN,bnt_msm_recoder_tb,bnt_msm_recoder,$(SEED)) rtl/bnt_pkg.sv rtl/msm/bnt_msm_pkg.sv \
	  rtl/msm/bnt_msm_recoder.sv dv/msm/stream/bnt_msm_recoder_tb.sv \
	  -GWINDOW_BITS=$(word 1,$(words)) -GWINDOWS_PER_PASS=$(word 2,$(words)) \
	  "-GSCALAR_MODULUS=256'h$(subst 0x,,$(modulus))" +dir=$(BUILD)/msm/recoder/$* \
	  > $(BUILD)/msm/recoder/$*/sim.log 2>&1 || (tail -20 $(BUILD)/msm/recoder/$*/sim.log; false)
	grep -E '^perf: ' $(BUILD)/msm/recoder/$*/sim.log
	grep -E '^recoder test passed, [1-9][0-9]* checks$$' $(BUILD)/msm/recoder/$*/sim.log

# the recoder bench under Verilator at the default window parameters, outside CI like the above
test-msm-recoder-verilator: test-msm-recoder-10-4-r
	mkdir -p $(BUILD)/msm/recoder/verilator
	$(VERILATOR) --binary --timing --assert -Wno-fatal -O1 --x-assign unique --x-initial unique \
	  rtl/bnt_pkg.sv rtl/msm/bnt_msm_pkg.sv rtl/msm/bnt_msm_recoder.sv \
	  dv/msm/stream/bnt_msm_recoder_tb.sv --top-module bnt_msm_recoder_tb -GWINDOW_BITS=10 \
	  -GWINDOWS_PER_PASS=4 "-GSCALAR_MODULUS=$(MSM_STREAM_BLS_R)" -Mdir $(BUILD)/msm/recoder/verilator \
	  -o Vtb -j 2 > $(BUILD)/msm/recoder/verilator/build.log 2>&1 || \
	  (tail -20 $(BUILD)/msm/recoder/verilator/build.log; false)
	$(BUILD)/msm/recoder/verilator/Vtb +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +dir=$(BUILD)/msm/recoder/10-4-r > $(BUILD)/msm/recoder/verilator/sim.log 2>&1 || \
	  (tail -20 $(BUILD)/msm/recoder/verilator/sim.log; false)
	grep -E '^recoder test passed, [1-9][0-9]* checks$$' $(BUILD)/msm/recoder/verilator/sim.log

MSM_UNIT_TESTS += test-msm-stream test-msm-recoder

# lint of the three units alone, at the default build and at a narrow one
MSM_STREAM_LINT_BUILDS := bnt_msm_dma-default bnt_msm_dma-narrow bnt_msm_loader-default \
  bnt_msm_loader-narrow bnt_msm_recoder-default bnt_msm_recoder-narrow
msm_lint_bnt_msm_dma-narrow_PARAMS := -GFIELD_W=64
msm_lint_bnt_msm_loader-narrow_PARAMS := $(msm_stream_64_PARAMS)
msm_lint_bnt_msm_recoder-narrow_PARAMS := -GFIELD_W=64 -GWINDOW_BITS=4 -GWINDOWS_PER_PASS=1 \
  "-GSCALAR_MODULUS=256'hfff1"

lint-msm-stream: $(addprefix lint-msm-stream-,$(MSM_STREAM_LINT_BUILDS))

lint-msm-stream-%:
	$(call LINT_VERILATOR_TOP,$(firstword $(subst -, ,$*))) dv/msm/stream/stream.vlt \
	  $(MSM_STREAM_RTL) $(msm_lint_$*_PARAMS)
	$(call LINT_SLANG_TOP,$(firstword $(subst -, ,$*))) -F dv/lint/slang.f $(MSM_STREAM_RTL) \
	  $(msm_lint_$*_PARAMS)

# latches, loops and undriven nets of the units alone
elab-msm-stream: ELAB_MACROS := dv/lint/macro_ports.sv
elab-msm-stream:
	$(foreach unit,bnt_msm_dma bnt_msm_loader bnt_msm_recoder,\
	  $(call ELAB_LINT_TOP,$(unit)) $(MSM_STREAM_RTL) &&) true

MSM_LINT += lint-msm-stream
MSM_ELAB += elab-msm-stream

.PHONY: test-msm-stream test-msm-stream-verilator test-msm-recoder test-msm-recoder-verilator \
  lint-msm-stream elab-msm-stream
