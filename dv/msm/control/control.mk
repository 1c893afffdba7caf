# MSM engine top level: lint of each shipped build, the design rule check, and the elaboration
# check of the segment count

MSM_BUILDS := full narrow
msm_full_PARAMS :=
msm_test_curve_PARAMS := -GFIELD_W=64 "-GMODULUS=384'h3fffffffffffffc7" -GCURVE_B=2 \
  "-GSCALAR_MODULUS=256'hfff1" -GWINDOW_BITS=4 -GWINDOWS_PER_PASS=2
msm_narrow_PARAMS := $(msm_test_curve_PARAMS) -GREDUCE_SEGMENTS=2

# Verilator runs out of memory on the full-width top with its twelve 384-bit multipliers, so the
# full build is linted by slang here and by Verilator unit by unit at 384 bits (lint-mul-384,
# lint-msm-padd, lint-msm-stream, lint-msm-accum)
lint-msm-full:
	$(call LINT_SLANG_TOP,bnt_msm_top) -F dv/lint/slang.f -F rtl/msm.f $(msm_full_PARAMS)

lint-msm-narrow:
	$(call LINT_VERILATOR_TOP,bnt_msm_top) dv/lint/bnt_msm_top.vlt -F rtl/msm.f $(msm_narrow_PARAMS)
	$(call LINT_SLANG_TOP,bnt_msm_top) -F dv/lint/slang.f -F rtl/msm.f $(msm_narrow_PARAMS)

elab-msm-%: ELAB_MACROS := dv/lint/macro_ports.sv
elab-msm-%:
	$(call ELAB_LINT_TOP,bnt_msm_top) -F rtl/msm.f $(msm_$*_PARAMS)

# more segments than buckets must stop elaboration with the reducer's message
test-msm-segments-check:
	mkdir -p $(BUILD)/msm-segments
	! $(call LINT_SLANG_TOP,bnt_msm_top) -F dv/lint/slang.f -F rtl/msm.f $(msm_test_curve_PARAMS) \
	  -GREDUCE_SEGMENTS=16 > $(BUILD)/msm-segments/elab.log 2>&1
	grep -E 'REDUCE_SEGMENTS 16 exceeds the 8 buckets' $(BUILD)/msm-segments/elab.log

MSM_LINT += $(addprefix lint-msm-,$(MSM_BUILDS))
MSM_ELAB += $(addprefix elab-msm-,$(MSM_BUILDS))
MSM_UNIT_TESTS += test-msm-segments-check

.PHONY: test-msm-segments-check
