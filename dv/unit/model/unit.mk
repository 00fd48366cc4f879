# Reference model tests

MODEL_DIR := dv/model

UNIT_TESTS += test-model

test-model:
	@$(RUN_TEST) $@ $(RESULTS) -- bash -c 'cd $(MODEL_DIR) && $(PYTHON) -m pytest -v && echo "PASS test-model"'

# Fixed-point decoder against the floating-point model, outside make test
ACCURACY_WORKERS ?= 8

.PHONY: accuracy
accuracy:
	$(PYTHON) $(MODEL_DIR)/accuracy.py --workers $(ACCURACY_WORKERS)

# Job files for the top-level testbench
.PHONY: model-jobs
model-jobs:
	$(PYTHON) $(MODEL_DIR)/gen_jobs.py $(BUILD)/model/jobs
