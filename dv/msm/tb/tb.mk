# MSM engine's top-level cases: the CI set at FIELD_W 64, the full-width set and the
# performance runs, each a folder of case files
MSM_CASES := dv/msm/tests/cases
MSM_TOP_CASES ?=
MSM_VERILATOR_CASES ?= n17_odd registers bad_desc_scalars_32 read_error_points_slverr abort_during
# the full-width case in CI, on short windows so that its job is short
MSM_CI_384_CASES ?= bls_ci_n2
MSM_PERF_TIMEOUT ?= 7200
MSM_KNOWN ?= dv/msm/known_failures.txt
MSM_TOP_RUN = $(PYTHON) dv/run_top.py --gen "$(PYTHON) dv/msm/tb/msm_case.py {case} {out}" \
  --known $(MSM_KNOWN) --seed $(SEED)

.PHONY: test-msm-top test-msm-top-384 test-msm-top-384-ci test-msm-perf test-msm-top-verilator

test-msm-top:
	$(MSM_TOP_RUN) --cases $(MSM_CASES) --out $(BUILD)/msm-top --jobs $(TOP_JOBS) --timeout $(CASE_TIMEOUT) \
	  --run "$(MSM_TOP_SIM_RUN)" $(if $(MSM_TOP_CASES),--only $(MSM_TOP_CASES))

test-msm-top-384:
	$(MSM_TOP_RUN) --cases $(MSM_CASES)/w384 --out $(BUILD)/msm-top-384 --jobs $(TOP_JOBS) \
	  --timeout $(MSM_PERF_TIMEOUT) \
	  --run "$(MSM_TOP_SIM_RUN)" $(if $(MSM_TOP_CASES),--only $(MSM_TOP_CASES))

test-msm-top-384-ci:
	$(MSM_TOP_RUN) --cases $(MSM_CASES)/w384 --out $(BUILD)/msm-top-384-ci --jobs $(TOP_JOBS) \
	  --timeout $(CASE_TIMEOUT) \
	  --run "$(MSM_TOP_SIM_RUN)" --only $(MSM_CI_384_CASES)

test-msm-perf:
	$(MSM_TOP_RUN) --cases $(MSM_CASES)/perf --out $(BUILD)/msm-perf --jobs $(TOP_JOBS) \
	  --timeout $(MSM_PERF_TIMEOUT) \
	  --run "$(MSM_TOP_SIM_RUN)"

# Verilator's random start state leaves outputs high in the first cycle of reset, so its runs
# keep their own list of known failures
test-msm-top-verilator: MSM_KNOWN := dv/msm/known_failures_verilator.txt
test-msm-top-verilator:
	$(MSM_TOP_RUN) --cases $(MSM_CASES) --out $(BUILD)/msm-top-verilator --jobs $(TOP_JOBS) \
	  --timeout $(CASE_TIMEOUT) \
	  --build "$(MSM_TOP_VLT_BUILD)" --run "$(MSM_TOP_VLT_RUN)" --error-line '$(VLT_ERROR_LINE)' \
	  --only $(MSM_VERILATOR_CASES)

MSM_TOP_TESTS += test-msm-top test-msm-top-384-ci
