# long performance runs, outside CI, one case a target
MSM_PERF_LONG_CASES = $(MSM_CASES)/perf_long
MSM_PERF_LONG_TIMEOUT ?= 7200
MSM_UTILIZATION_TARGET := 0.85

.PHONY: test-msm-perf-2p16 test-msm-perf-4096

# The runner only reports the ratio, so the target is compared here, and a log without the
# ratio fails.
test-msm-perf-2p16:
	$(MSM_TOP_RUN) --cases $(MSM_PERF_LONG_CASES) --out $(BUILD)/msm-perf-2p16 --jobs 1 \
	  --timeout $(MSM_PERF_LONG_TIMEOUT) --run "$(MSM_TOP_SIM_RUN)" --only perf_2p16_r
	awk -v target=$(MSM_UTILIZATION_TARGET) \
	  '/^show adder_utilization / { seen = 1; value = $$3 } \
	   END { if (!seen) { print "no adder utilization in the log"; exit 1 } \
	         print "adder utilization " value ", target at least " target; exit (value < target) }' \
	  $(BUILD)/msm-perf-2p16/cases/perf_2p16_r/sim.log

test-msm-perf-4096:
	$(MSM_TOP_RUN) --cases $(MSM_PERF_LONG_CASES) --out $(BUILD)/msm-perf-4096 --jobs 1 \
	  --timeout $(MSM_PERF_LONG_TIMEOUT) --run "$(MSM_TOP_SIM_RUN)" --only perf_4096_r
