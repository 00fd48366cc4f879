# Job queue, register and DMA tests at the top level

TBQ_JOBS := $(TB_DIR)/queue_jobs
TBQ_CASES := $(wildcard $(TB_CASES)/queue_*.cases)

# Model job files of the queue tests
TBQ_MODEL_STAMP := $(TBQ_JOBS)/.written
$(TBQ_MODEL_STAMP): dv/model/gen_queue_jobs.py dv/model/gen_jobs.py $(wildcard dv/model/ogcmodel/*.py) $(TBQ_CASES)
	@echo "[tb] writing queue-test job files with the reference model"
	@mkdir -p $(TBQ_JOBS)
	@$(PYTHON) dv/model/gen_queue_jobs.py $(TBQ_JOBS) >$(TB_DIR)/gen_queue_jobs.log 2>&1 || (tail -5 $(TB_DIR)/gen_queue_jobs.log; false)
	@touch $@

# Register header against the RTL definitions
UNIT_TESTS += test-regs-header
test-regs-header:
	@$(RUN_TEST) $@ $(RESULTS) -- env TMPDIR=/tmp $(PYTHON) dv/sw/check_regs_header.py --out $(BUILD)/regs_header
