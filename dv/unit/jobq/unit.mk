# Job queue and register file unit tests

JOBQ_SRCS := -Irtl -f rtl/common/common.f -f rtl/jobq/jobq.f rtl/top/ogc_regs.v $(MODELS_V) \
	dv/checkers/ogc_fifo_chk.sv dv/checkers/ogc_common_binds.sv \
	dv/checkers/ogc_jobq_chk.sv dv/checkers/ogc_jobq_retry_chk.sv dv/checkers/ogc_jobq_search_chk.sv dv/checkers/ogc_regs_chk.sv dv/checkers/ogc_jobq_binds.sv dv/checkers/ogc_cover_regs.sv dv/checkers/ogc_cover_jobq.sv \
	dv/unit/jobq/jobq_dma_model.sv dv/unit/jobq/jobq_engine_model.sv dv/unit/jobq/tb_jobq.sv

UNIT_TESTS += test-jobq test-jobq-small
test-jobq:
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(JOBQ_SRCS),tb_jobq,1)
test-jobq-small:
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(JOBQ_SRCS) -G ENABLE_ENC=0 -G ENABLE_COMB=0 -G MAX_L=4,tb_jobq,2)

UNIT_TESTS += test-jobq-random-state
test-jobq-random-state:
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(JOBQ_SRCS) $(call sim_rand_state,7,ogc_jobq),tb_jobq,7)

# Completion checker, which the formal checks mirror
JOBQ_SRCS += dv/checkers/ogc_jobq_progress_chk.sv

FORMAL_TARGETS += formal-jobq formal-jobq-small formal-jobq-found formal-jobq-deep formal-jobq-cover

.PHONY: formal-jobq formal-jobq-small formal-jobq-found formal-jobq-deep formal-jobq-cover
formal-jobq:
	@$(RUN_TEST) $@ $(RESULTS) -- dv/formal/jobq/run.sh bmc $(BUILD)/jobq/formal_bmc
formal-jobq-small:
	@$(RUN_TEST) $@ $(RESULTS) -- dv/formal/jobq/run.sh small $(BUILD)/jobq/formal_small
formal-jobq-found:
	@$(RUN_TEST) $@ $(RESULTS) -- dv/formal/jobq/run.sh found $(BUILD)/jobq/formal_found
formal-jobq-deep:
	@$(RUN_TEST) $@ $(RESULTS) -- dv/formal/jobq/run.sh deep $(BUILD)/jobq/formal_deep
formal-jobq-cover:
	@$(RUN_TEST) $@ $(RESULTS) -- dv/formal/jobq/run.sh cover $(BUILD)/jobq/formal_cover
