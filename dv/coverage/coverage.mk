COVERAGE_OUT ?= $(BUILD)/coverage
COVERAGE_BUILD_JOBS ?= 2
COVERAGE_JOBS ?= $(JOBS)
COVERAGE_TOGGLE ?= 0
COVERAGE_MIN_LINE ?= 90
COVERAGE_MIN_BRANCH ?= 90

# one case or more per build, chosen for coverage of the RTL and the cover points with few
# builds, because a build takes longer than the runs
COVERAGE_CASES ?= sweep_w16_o6_l1 interrupt bad_root_w16 non_canonical_w16 \
  axi_write_error random_w16_o6_l2 high_address small_rings pointwise_w16_l4 \
  abort abort_moments reset_points disable_in_flight random_w32_o7_l4 \
  registers bad_desc axi_read_error enable_gate append_while_busy non_canonical bad_root \
  roundtrip_w256 random_w256_o6_l1 queue_fetch_error queue_status_error \
  fs_o6_w16_l4 fs_non_canonical fs_ordering fse_column_error_w32 fse_abort_passes_w16 \
  fs_bad_root fs_coset_o6_w16_l4 reg_stall_w16_o6_l4 pw_read_error_w16_o6_l4 \
  fse_l0_non_canonical_o7 fse_l0_axi_error_o7 fse_l0_bad_root_o7 fse_coset_abort_o4 \
  reg_map_w16_o4_l1

COVERAGE_FLAGS := --coverage-line --coverage-user $(if $(filter 1,$(COVERAGE_TOGGLE)),--coverage-toggle)
# the model is compiled without optimization because gcc takes over twenty minutes a file on
# the generated code of the 256-bit multiplier at -Os, far longer than the runs it would save
COVERAGE_CFLAGS := -MAKEFLAGS 'OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0'
COVERAGE_VLT_BUILD = $(TOP_VLT_BUILD) $(COVERAGE_FLAGS) $(COVERAGE_CFLAGS) -j $(COVERAGE_BUILD_JOBS) \
  dv/tb/bnt_cover.sv
COVERAGE_VLT_RUN = $(TOP_VLT_RUN) +verilator+coverage+file+{script}.dat

.PHONY: coverage coverage-ntt

# both engines, each with its own report, limits and cover points
coverage: coverage-ntt coverage-msm

coverage-ntt:
	rm -rf $(COVERAGE_OUT)/cases $(COVERAGE_OUT)/report
	status=0; \
	$(PYTHON) dv/run_top.py --out $(COVERAGE_OUT) --jobs $(COVERAGE_JOBS) --seed $(SEED) \
	  --timeout $(CASE_TIMEOUT) --build "$(COVERAGE_VLT_BUILD)" --run "$(COVERAGE_VLT_RUN)" \
	  --only $(COVERAGE_CASES) || status=1; \
	$(PYTHON) dv/coverage/coverage_report.py --out $(COVERAGE_OUT) --cases $(COVERAGE_CASES) \
	  --exclusions dv/coverage/exclusions.txt --known-misses dv/coverage/known_misses.txt \
	  --plan doc/test_plan.rst --skip 'rtl/msm/*' \
	  --min-line $(COVERAGE_MIN_LINE) --min-branch $(COVERAGE_MIN_BRANCH) || status=1; \
	exit $$status
