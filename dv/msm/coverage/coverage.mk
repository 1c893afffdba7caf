# MSM engine: line, branch and cover point coverage under Verilator, from the top level at the
# narrow builds and from the unit benches, merged in one report

MSM_COVERAGE_OUT ?= $(BUILD)/msm-coverage
MSM_COVERAGE_JOBS ?= $(COVERAGE_JOBS)

# Top-level cases, on the narrow build. A run takes 30 to 130 s of CPU at -O0, so the list holds
# the fewest cases that, with the unit benches, hit every line, branch and cover point bin that
# the whole CI set hit in one run. The other CI builds (K 1 and 3, S 1, the default windows)
# would each cost a build as long as this one, and their generate branches are run by the
# reducer and scheduler benches.
MSM_COVERAGE_CASES ?= bad_desc_opcode abort_before abort_fetch abort_result_write interrupt \
  noncanon_outside_bits read_error_points_slverr write_error_result queue_error_status \
  points_negated_pairs abort_between_passes_drain abort_between_passes_reduction \
  abort_last_pass_combination abort_status_write

MSM_COVERAGE_VLT_BUILD = $(MSM_TOP_VLT_BUILD) $(COVERAGE_FLAGS) $(COVERAGE_CFLAGS) \
  -j $(COVERAGE_BUILD_JOBS) dv/msm/tb/bnt_msm_cover.sv
MSM_COVERAGE_VLT_RUN = $(MSM_TOP_VLT_RUN) +verilator+coverage+file+{script}.dat

# unit benches, named KIND-BUILD: top, files, parameters, what to make first, run options and the
# passing line of each kind, with the build as the first argument and {dir} as the bench's folder
MSM_COVERAGE_UNITS := sched-c4k1 reduce-c5k1s1 reduce-c6k2s8t reduce-c10k4s16f stream-64

msm_cov_sched_TOP = tb_msm_sched
msm_cov_sched_FILES = $(ACCUM_TB_FILES) dv/msm/accum/tb_msm_sched.sv
msm_cov_sched_PARAMS = $(ACCUM_NARROW) $(sched_$(1)_PARAMS)
msm_cov_sched_PASS = ^sched: [1-9][0-9]* passed, 0 failed$$

msm_cov_reduce_TOP = tb_msm_reduce
msm_cov_reduce_FILES = $(ACCUM_TB_FILES) dv/msm/accum/tb_msm_reduce.sv
msm_cov_reduce_PARAMS = $(ACCUM_NARROW) $(filter -G%,$(reduce_$(1)_PARAMS))
msm_cov_reduce_RUN = $(filter-out -G%,$(reduce_$(1)_PARAMS))
msm_cov_reduce_PASS = ^reduce: [1-9][0-9]* passed, 0 failed$$

msm_cov_stream_TOP = bnt_msm_stream_tb
msm_cov_stream_FILES = $(MSM_STREAM_RTL) -f dv/msm/stream/stream_tb.f
msm_cov_stream_PARAMS = $(msm_stream_$(1)_PARAMS)
msm_cov_stream_PASS = ^stream test passed, [1-9][0-9]* checks$$

# recoder builds as window bits, windows per pass and scalar modulus (r for BLS12-381's)
msm_cov_recoder_words = $(word $(2),$(subst -, ,$(1)))
msm_cov_recoder_modulus = $(call msm_recoder_modulus,$(call msm_cov_recoder_words,$(1),3))
msm_cov_recoder_TOP = bnt_msm_recoder_tb
msm_cov_recoder_FILES = rtl/bnt_pkg.sv rtl/msm/bnt_msm_pkg.sv rtl/msm/bnt_msm_recoder.sv \
  dv/msm/stream/bnt_msm_recoder_tb.sv
msm_cov_recoder_PARAMS = -GWINDOW_BITS=$(call msm_cov_recoder_words,$(1),1) \
  -GWINDOWS_PER_PASS=$(call msm_cov_recoder_words,$(1),2) \
  "-GSCALAR_MODULUS=256'h$(subst 0x,,$(call msm_cov_recoder_modulus,$(1)))"
msm_cov_recoder_PREPARE = $(PYTHON) dv/msm/stream/recoder_vectors.py \
  --window-bits $(call msm_cov_recoder_words,$(1),1) \
  --windows-per-pass $(call msm_cov_recoder_words,$(1),2) \
  --scalar-modulus $(call msm_cov_recoder_modulus,$(1)) --seed $(SEED) --out {dir}
msm_cov_recoder_RUN = +dir={dir}
msm_cov_recoder_PASS = ^recoder test passed, [1-9][0-9]* checks$$

# The adder bench is not in the default list, because its build of twelve multipliers costs as
# much as the top level's and the top level runs every line of the adder. It can be added by
# name (padd-64), and keeps to a few hundred sums.
MSM_COVERAGE_PADD_COUNT ?= 300
msm_cov_padd_TOP = bnt_msm_padd_tb
msm_cov_padd_FILES = $(PADD_RTL) dv/msm/padd/bnt_msm_padd_tb.sv
msm_cov_padd_PARAMS = $(call PADD_PARAMS,$(1))
msm_cov_padd_PREPARE = $(PYTHON) dv/msm/padd/padd_vectors.py --width $(PADD_WIDTH_$(1)) \
  --modulus $(PADD_MODULUS_$(1)) --curve-b $(PADD_CURVE_B_$(1)) --count $(MSM_COVERAGE_PADD_COUNT) \
  --seed $(SEED) --out {dir}
msm_cov_padd_RUN = +VECTORS={dir}
msm_cov_padd_PASS = ^msm_padd: [1-9][0-9]* passed, 0 failed$$

# $(call msm_cov_field,unit,FIELD) gives the field of the unit's kind for its build
msm_cov_kind = $(firstword $(subst -, ,$(1)))
msm_cov_field = $(subst {dir},$(MSM_COVERAGE_OUT)/units/$(1),$(call \
  msm_cov_$(call msm_cov_kind,$(1))_$(2),$(patsubst $(call msm_cov_kind,$(1))-%,%,$(1))))

.PHONY: coverage-msm $(addprefix coverage-msm-unit-,$(MSM_COVERAGE_UNITS) padd-64)

$(addprefix coverage-msm-unit-,$(MSM_COVERAGE_UNITS) padd-64): coverage-msm-unit-%:
	rm -rf $(MSM_COVERAGE_OUT)/units/$*
	mkdir -p $(MSM_COVERAGE_OUT)/units/$*
	$(call msm_cov_field,$*,PREPARE)
	start=$$(date +%s); $(MSM_UNIT_VLT_BUILD) $(COVERAGE_FLAGS) \
	  $(COVERAGE_CFLAGS) -j $(COVERAGE_BUILD_JOBS) $(call msm_cov_field,$*,FILES) dv/msm/tb/bnt_msm_cover.sv \
	  --top-module $(call msm_cov_field,$*,TOP) $(call msm_cov_field,$*,PARAMS) \
	  -Mdir $(MSM_COVERAGE_OUT)/units/$*/obj -o Vtb \
	  > $(MSM_COVERAGE_OUT)/units/$*/build.log 2>&1 || \
	  { tail -20 $(MSM_COVERAGE_OUT)/units/$*/build.log; exit 1; }; \
	echo "coverage-msm: $* built in $$(( $$(date +%s) - start )) s"
	start=$$(date +%s); $(MSM_COVERAGE_OUT)/units/$*/obj/Vtb $(MSM_UNIT_VLT_RUN) \
	  +verilator+coverage+file+$(MSM_COVERAGE_OUT)/units/$*/coverage.dat +seed=$(SEED) \
	  $(call msm_cov_field,$*,RUN) > $(MSM_COVERAGE_OUT)/units/$*/sim.log 2>&1 || \
	  { tail -20 $(MSM_COVERAGE_OUT)/units/$*/sim.log; exit 1; }; \
	echo "coverage-msm: $* ran in $$(( $$(date +%s) - start )) s"
	grep -E '$(call msm_cov_field,$*,PASS)' $(MSM_COVERAGE_OUT)/units/$*/sim.log

# The unit benches build one at a time beside the top level's build and runs, which take the
# other core. A failed case, bench or report fails the target only after all have run.
coverage-msm: MSM_KNOWN := dv/msm/known_failures_verilator.txt
coverage-msm:
	rm -rf $(MSM_COVERAGE_OUT)/cases $(MSM_COVERAGE_OUT)/units $(MSM_COVERAGE_OUT)/report
	mkdir -p $(MSM_COVERAGE_OUT)
	status=0; \
	$(MAKE) --no-print-directory -j1 -k $(addprefix coverage-msm-unit-,$(MSM_COVERAGE_UNITS)) \
	  > $(MSM_COVERAGE_OUT)/units.log 2>&1 & units=$$!; \
	$(MSM_TOP_RUN) --cases $(MSM_CASES) --out $(MSM_COVERAGE_OUT) --jobs $(MSM_COVERAGE_JOBS) --timeout $(CASE_TIMEOUT) \
	  --build "$(MSM_COVERAGE_VLT_BUILD)" --run "$(MSM_COVERAGE_VLT_RUN)" \
	  --error-line '$(VLT_ERROR_LINE)' --only $(MSM_COVERAGE_CASES) || status=1; \
	wait $$units || status=1; \
	grep -E '^coverage-msm|^make.*Error' $(MSM_COVERAGE_OUT)/units.log; \
	$(PYTHON) dv/coverage/coverage_report.py --out $(MSM_COVERAGE_OUT) --cases $(MSM_COVERAGE_CASES) \
	  --data $(foreach unit,$(MSM_COVERAGE_UNITS),$(MSM_COVERAGE_OUT)/units/$(unit)/coverage.dat) \
	  --files 'rtl/msm/*.sv' --shared 'rtl/mul/*.sv' 'rtl/common/*.sv' 'rtl/csr/bnt_perf_counter.sv' \
	  'rtl/bnt_pkg.sv' 'rtl/dma/bnt_dma_pkg.sv' \
	  --exclusions dv/msm/coverage/exclusions.txt --known-misses dv/msm/coverage/known_misses.txt \
	  --plan doc/msm_test_plan.rst --cover-source data \
	  --min-line $(COVERAGE_MIN_LINE) --min-branch $(COVERAGE_MIN_BRANCH) || status=1; \
	exit $$status
