# line, branch and cover point coverage of the top-level testbench under Verilator

COVERAGE_OUT ?= $(BUILD)/coverage
COVERAGE_BUILD_JOBS ?= 2
COVERAGE_TOGGLE ?= 0
COVERAGE_MIN_LINE ?= 90
COVERAGE_MIN_BRANCH ?= 90

# one case or more per build the cases use, chosen for coverage of the RTL
COVERAGE_CASES ?= sweep_w16_o6_l1 sweep_w256_o6_l4 sweep_w32_o5_l2 sweep_w64_o4_l4 \
  sweep_w16_o8_l4 abort append_while_busy axi_read_error axi_write_error bad_desc bad_root \
  bad_root_w16 disable_in_flight enable_gate high_address interrupt mixed_stream \
  non_canonical non_canonical_w16 pointwise_w16_l4 pointwise_w256_l1 queue_fetch_error \
  queue_status_error random_w16_o6_l2 random_w32_o7_l4 random_w64_o5_l4 registers \
  reset_traffic ring_wrap roundtrip_w256

COVERAGE_FLAGS := --coverage-line --coverage-user $(if $(filter 1,$(COVERAGE_TOGGLE)),--coverage-toggle)
COVERAGE_VLT_BUILD = $(TOP_VLT_BUILD) $(COVERAGE_FLAGS) -j $(COVERAGE_BUILD_JOBS) dv/tb/bnt_cover.sv
COVERAGE_VLT_RUN = $(TOP_VLT_RUN) +verilator+coverage+file+{script}.dat

.PHONY: coverage

coverage:
	rm -rf $(COVERAGE_OUT)/cases $(COVERAGE_OUT)/report
	status=0; \
	$(PYTHON) dv/run_top.py --out $(COVERAGE_OUT) --jobs $(JOBS) --seed $(SEED) \
	  --timeout $(CASE_TIMEOUT) --build "$(COVERAGE_VLT_BUILD)" --run "$(COVERAGE_VLT_RUN)" \
	  --only $(COVERAGE_CASES) || status=1; \
	$(PYTHON) dv/coverage/coverage_report.py --out $(COVERAGE_OUT) --cases $(COVERAGE_CASES) \
	  --exclusions dv/coverage/exclusions.txt --plan doc/test_plan.rst \
	  --min-line $(COVERAGE_MIN_LINE) --min-branch $(COVERAGE_MIN_BRANCH) || status=1; \
	exit $$status
