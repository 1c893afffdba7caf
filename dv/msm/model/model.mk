MSM_MODEL_TESTS += test-msm-model

.PHONY: test-msm-model msm-curves

test-msm-model:
	$(PYTHON) -m pytest -q dv/msm/model

msm-curves:
	$(PYTHON) dv/msm/model/test_curve.py
