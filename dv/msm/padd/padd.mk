# point adder: unit benches at 64 bits on the test curves and at 384 bits on BLS12-381, lint of
# the adder alone, and synthesis of its logic outside the multipliers

# builds: the two shipped widths, and the test curves with the largest b3 tables
PADD_BUILDS := 64 384 64b16 61b15
PADD_WIDTH_64 := 64
PADD_MODULUS_64 := 0x3fffffffffffffc7
PADD_CURVE_B_64 := 2
PADD_COUNT_64 := 2000
PADD_WIDTH_384 := 384
PADD_MODULUS_384 := 0x1a0111ea397fe69a4b1ba7b6434bacd764774b84f38512bf6730d2a0f6b0f6241eabfffeb153ffffb9feffffffffaaab
PADD_CURVE_B_384 := 4
# the 384-bit run stays short because it runs in CI
PADD_COUNT_384 := 300
PADD_PY_ECC_SHARE_384 := 0.25
PADD_WIDTH_64b16 := 64
PADD_MODULUS_64b16 := $(PADD_MODULUS_64)
PADD_CURVE_B_64b16 := 16
PADD_COUNT_64b16 := 1000
PADD_WIDTH_61b15 := 64
PADD_MODULUS_61b15 := 0x1fffffffffffffff
PADD_CURVE_B_61b15 := 15
PADD_COUNT_61b15 := 1000
# adder latency target
PADD_LATENCY_TARGET := 120
PADD_PARAMS = -GFIELD_W=$(PADD_WIDTH_$(1)) "-GMODULUS=384'h$(subst 0x,,$(PADD_MODULUS_$(1)))" \
  -GCURVE_B=$(PADD_CURVE_B_$(1))
PADD_RTL := rtl/bnt_pkg.sv -F rtl/mont_mul.f rtl/msm/bnt_msm_pkg.sv -F rtl/msm/arith.f
PADD_TESTS := $(addprefix test-msm-padd-,$(PADD_BUILDS))

.PHONY: test-msm-padd $(PADD_TESTS) test-msm-padd-verilator lint-msm-padd lint-msm-padd-64 \
  lint-msm-padd-steps lint-msm-padd-slang elab-msm-padd synth-msm-padd

test-msm-padd: $(PADD_TESTS)

$(PADD_TESTS): test-msm-padd-%:
	mkdir -p $(BUILD)/msm/padd/$*
	$(PYTHON) dv/msm/padd/padd_vectors.py --width $(PADD_WIDTH_$*) --modulus $(PADD_MODULUS_$*) \
	  --curve-b $(PADD_CURVE_B_$*) --count $(PADD_COUNT_$*) --py-ecc-share $(or $(PADD_PY_ECC_SHARE_$*),0) \
	  --seed $(SEED) --out $(BUILD)/msm/padd/$*
	$(call SIM_RUN,bnt_msm_padd_tb,bnt_msm_padd,$(SEED)) $(PADD_RTL) dv/msm/padd/bnt_msm_padd_tb.sv \
	  $(call PADD_PARAMS,$*) -GLATENCY_TARGET=$(PADD_LATENCY_TARGET) +VECTORS=$(BUILD)/msm/padd/$* \
	  > $(BUILD)/msm/padd/$*/sim.log 2>&1 || (tail -20 $(BUILD)/msm/padd/$*/sim.log; false)
	grep -E '^msm_padd: latency [0-9]+ to [0-9]+ cycles over [1-9][0-9]* sums, target at most $(PADD_LATENCY_TARGET)$$' \
	  $(BUILD)/msm/padd/$*/sim.log
	grep -E '^msm_padd: [0-9]+ (issued back to back|against)' $(BUILD)/msm/padd/$*/sim.log
	grep -E '^msm_padd: [1-9][0-9]* passed, 0 failed$$' $(BUILD)/msm/padd/$*/sim.log

# The 64-bit bench in Verilator, from unknown initial values. It stays out of CI because the C++
# of twelve multipliers takes tens of minutes to compile.
test-msm-padd-verilator:
	mkdir -p $(BUILD)/msm/padd/verilator
	$(PYTHON) dv/msm/padd/padd_vectors.py --width $(PADD_WIDTH_64) --modulus $(PADD_MODULUS_64) \
	  --curve-b $(PADD_CURVE_B_64) --count $(PADD_COUNT_64) --seed $(SEED) \
	  --out $(BUILD)/msm/padd/verilator
	$(VERILATOR) --binary --timing --assert -Wno-fatal -O1 --x-assign unique --x-initial unique \
	  $(PADD_RTL) dv/msm/padd/bnt_msm_padd_tb.sv --top-module bnt_msm_padd_tb $(call PADD_PARAMS,64) \
	  -GLATENCY_TARGET=$(PADD_LATENCY_TARGET) \
	  -Mdir $(BUILD)/msm/padd/verilator -o Vtb -j 2 > $(BUILD)/msm/padd/verilator/build.log 2>&1 || \
	  (tail -20 $(BUILD)/msm/padd/verilator/build.log; false)
	$(BUILD)/msm/padd/verilator/Vtb +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +VECTORS=$(BUILD)/msm/padd/verilator > $(BUILD)/msm/padd/verilator/sim.log 2>&1 || \
	  (tail -20 $(BUILD)/msm/padd/verilator/sim.log; false)
	grep -E '^msm_padd: latency [0-9]+ to [0-9]+ cycles over [1-9][0-9]* sums, target at most $(PADD_LATENCY_TARGET)$$' \
	  $(BUILD)/msm/padd/verilator/sim.log
	grep -E '^msm_padd: [1-9][0-9]* passed, 0 failed$$' $(BUILD)/msm/padd/verilator/sim.log

MSM_UNIT_TESTS += $(PADD_TESTS)

# The coverage run of this bench (coverage-msm-unit-padd-64, dv/msm/coverage/coverage.mk, read
# before this file) needs the target too, since the bench stops without it.
msm_cov_padd_PARAMS += -GLATENCY_TARGET=$(PADD_LATENCY_TARGET)

# Verilator takes the whole adder at 64 bits and its logic outside the multipliers at 384 bits,
# because twelve 384-bit multipliers need more memory than the machine gives a lint run. The
# multiplier alone is linted at 384 bits by lint-mul-384. Slang takes the whole adder at both.
# The two Verilator runs take minutes each, so they are targets of their own that run side by
# side.
lint-msm-padd: lint-msm-padd-64 lint-msm-padd-steps lint-msm-padd-slang

lint-msm-padd-64:
	$(call LINT_VERILATOR_TOP,bnt_msm_padd) dv/msm/padd/padd.vlt $(PADD_RTL) $(call PADD_PARAMS,64)

lint-msm-padd-steps:
	$(call LINT_VERILATOR_TOP,bnt_msm_padd_steps) dv/msm/padd/padd.vlt $(PADD_RTL)

lint-msm-padd-slang:
	$(call LINT_SLANG_TOP,bnt_msm_padd) -F dv/lint/slang.f $(PADD_RTL)
	$(call LINT_SLANG_TOP,bnt_msm_padd) -F dv/lint/slang.f $(PADD_RTL) $(call PADD_PARAMS,64)

MSM_LINT += lint-msm-padd

# Twelve multipliers at 384 bits are millions of cells, so synthesis takes the adder's logic
# outside them, bnt_msm_padd_steps, at 384 bits. The multiplier has its own synthesis target.
synth-msm-padd: export SYNTH_TOP := bnt_msm_padd_steps
synth-msm-padd: export SYNTH_FILES := $(BUILD)/synth/msm_padd.f
synth-msm-padd: export SYNTH_SDC := syn/bnt_msm_padd.sdc
synth-msm-padd: export SYNTH_OUT := $(BUILD)/synth/bnt_msm_padd_steps
synth-msm-padd: export SYNTH_LIBS := $(ASAP7_SLOW_LIBS)
synth-msm-padd: export SYNTH_MACRO_LIBS := $(ASAP7_MACRO_LIBS)
synth-msm-padd: export SYNTH_DONT_USE := $(ASAP7_DONT_USE)
synth-msm-padd: export SYNTH_THREADS := $(JOBS)

synth-msm-padd:
	mkdir -p $(SYNTH_OUT)
	printf '%s\n' '$(CURDIR)/rtl/bnt_pkg.sv' '-F $(CURDIR)/rtl/mont_mul.f' \
	  '$(CURDIR)/rtl/msm/bnt_msm_pkg.sv' '-F $(CURDIR)/rtl/msm/arith.f' > $(SYNTH_FILES)
	$(SYNTH) 2>&1 | tee $(SYNTH_OUT)/synth.log; exit $${PIPESTATUS[0]}

# design rule check of the whole adder at both widths
elab-msm-padd: ELAB_MACROS := dv/lint/macro_ports.sv
elab-msm-padd:
	$(call ELAB_LINT_TOP,bnt_msm_padd) $(PADD_RTL)
	$(call ELAB_LINT_TOP,bnt_msm_padd) $(PADD_RTL) $(call PADD_PARAMS,64)

MSM_ELAB += elab-msm-padd
