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

# Named seeds
seed_queue_boot := 211
seed_queue_boot_small := 212
seed_queue_word := 213
seed_queue_word_small := 214
seed_queue_counters := 215
seed_queue_counters_small := 216
seed_queue_dma := 217
seed_queue_dma_small := 218

TBQ_BOOT_JOBS := $(TB_CASES)/invalid_descriptors.jobs $(TB_CASES)/zero_codewords.jobs $(TBQ_JOBS)/queue_heads.jobs $(TBQ_JOBS)/queue_crc_fail.jobs
TBQ_COUNTER_JOBS := $(TBQ_BOOT_JOBS) $(TBQ_JOBS)/queue_dma.jobs
TBQ_FAST_MEM := +mem_latency=4 +mem_stall=10 +mem_reorder=1
TBQ_DMA_MEM := +mem_latency=30 +mem_stall=30 +mem_reorder=1

# Posting, doorbells and aborts in the first cycles after reset, from the random start state
TOP_TESTS += test-top-queue-boot
test-top-queue-boot: $(TBQ_MODEL_STAMP)
	@$(call tb_join,$@,$(TBQ_BOOT_JOBS))
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,$(seed_queue_boot),+test=queue_boot +jobs=$(TB_DIR)/$@.jobs $(TBQ_FAST_MEM))

TOP_TESTS += test-top-queue-boot-small
test-top-queue-boot-small: $(TBQ_MODEL_STAMP)
	@$(call tb_join,$@,$(TBQ_BOOT_JOBS))
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,$(seed_queue_boot_small),$(TB_SMALL) +test=queue_boot +jobs=$(TB_DIR)/$@.jobs $(TBQ_FAST_MEM))

# Aborts and fetches on neighbouring indices of one abort-bit word
TOP_TESTS += test-top-queue-word
test-top-queue-word: $(TBQ_MODEL_STAMP)
	@$(call tb_join,$@,$(TBQ_BOOT_JOBS))
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,$(seed_queue_word),+test=queue_word +jobs=$(TB_DIR)/$@.jobs $(TBQ_FAST_MEM))

TOP_TESTS += test-top-queue-word-small
test-top-queue-word-small: $(TBQ_MODEL_STAMP)
	@$(call tb_join,$@,$(TBQ_BOOT_JOBS))
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,$(seed_queue_word_small),$(TB_SMALL) +test=queue_word +jobs=$(TB_DIR)/$@.jobs $(TBQ_FAST_MEM))

# Counters after bursts of CRC failures and of aborts, beside error responses
TOP_TESTS += test-top-queue-counters
test-top-queue-counters: $(TBQ_MODEL_STAMP)
	@$(call tb_join,$@,$(TBQ_COUNTER_JOBS))
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,$(seed_queue_counters),+test=queue_counters +jobs=$(TB_DIR)/$@.jobs $(TB_STRESS))

TOP_TESTS += test-top-queue-counters-small
test-top-queue-counters-small: $(TBQ_MODEL_STAMP)
	@$(call tb_join,$@,$(TBQ_COUNTER_JOBS))
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,$(seed_queue_counters_small),$(TB_SMALL) +test=queue_counters +jobs=$(TB_DIR)/$@.jobs $(TB_STRESS))

# Decode and encode buffers at every byte offset, back to back, with reordering and stalls
TOP_TESTS += test-top-dma
test-top-dma: $(TBQ_MODEL_STAMP)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,$(seed_queue_dma),+test=queue_dma +jobs=$(TBQ_JOBS)/queue_dma.jobs $(TBQ_DMA_MEM))

TOP_TESTS += test-top-dma-small
test-top-dma-small: $(TBQ_MODEL_STAMP)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,$(seed_queue_dma_small),$(TB_SMALL) +test=queue_dma +jobs=$(TBQ_JOBS)/queue_dma.jobs $(TBQ_DMA_MEM))
