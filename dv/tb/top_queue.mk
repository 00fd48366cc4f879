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
# A completion beside an error response (cp_cnt_cpl_beside_err) comes only by chance. With
# simplified nodes seed 215 no longer gave one, and 223 does.
seed_queue_counters := 233
seed_queue_counters_small := 216
seed_queue_dma := 217
seed_queue_dma_small := 218
seed_queue_fatal_next := 219
seed_queue_fatal_next_small := 220
seed_queue_fatal_halt := 221

TBQ_BOOT_JOBS := $(TB_CASES)/invalid_descriptors.jobs $(TB_CASES)/zero_codewords.jobs $(TBQ_JOBS)/queue_heads.jobs $(TBQ_JOBS)/queue_crc_fail.jobs
TBQ_COUNTER_JOBS := $(TBQ_BOOT_JOBS) $(TBQ_JOBS)/queue_dma.jobs
TBQ_FAST_MEM := +mem_latency=4 +mem_stall=10 +mem_reorder=1
TBQ_DMA_MEM := +mem_latency=30 +mem_stall=30 +mem_reorder=1
TBQ_SLOW_WRITE_MEM := +mem_latency=120 +mem_stall=10 +mem_reorder=1

# Posting, doorbells and aborts in the first cycles after reset, from the random start state
$(eval $(call top_test,top-queue-boot,default,$(seed_queue_boot),+test=queue_boot $(TBQ_FAST_MEM),$(TBQ_BOOT_JOBS),$(TBQ_MODEL_STAMP)))
$(eval $(call top_test,top-queue-boot-small,small,$(seed_queue_boot_small),+test=queue_boot $(TBQ_FAST_MEM),$(TBQ_BOOT_JOBS),$(TBQ_MODEL_STAMP)))

# Aborts and fetches on neighbouring indices of one abort-bit word
$(eval $(call top_test,top-queue-word,default,$(seed_queue_word),+test=queue_word $(TBQ_FAST_MEM),$(TBQ_BOOT_JOBS),$(TBQ_MODEL_STAMP)))
$(eval $(call top_test,top-queue-word-small,small,$(seed_queue_word_small),+test=queue_word $(TBQ_FAST_MEM),$(TBQ_BOOT_JOBS),$(TBQ_MODEL_STAMP)))

# Counters after bursts of CRC failures and of aborts, beside error responses
$(eval $(call top_test,top-queue-counters,default,$(seed_queue_counters),+test=queue_counters $(TB_STRESS),$(TBQ_COUNTER_JOBS),$(TBQ_MODEL_STAMP)))
$(eval $(call top_test,top-queue-counters-small,small,$(seed_queue_counters_small),+test=queue_counters $(TB_STRESS),$(TBQ_COUNTER_JOBS),$(TBQ_MODEL_STAMP)))

# Decode and encode buffers at every byte offset, back to back, with reordering and stalls
$(eval $(call top_test,top-dma,default,$(seed_queue_dma),+test=queue_dma $(TBQ_DMA_MEM),$(TBQ_JOBS)/queue_dma.jobs,$(TBQ_MODEL_STAMP)))
$(eval $(call top_test,top-dma-small,small,$(seed_queue_dma_small),+test=queue_dma $(TBQ_DMA_MEM),$(TBQ_JOBS)/queue_dma.jobs,$(TBQ_MODEL_STAMP)))

# A completion-record write answered with an error while later records are ready, then recovery by reset
$(eval $(call top_test,top-fatal-next,default,$(seed_queue_fatal_next),+test=queue_fatal_next $(TBQ_SLOW_WRITE_MEM),$(TB_BASIC),))
$(eval $(call top_test,top-fatal-next-small,small,$(seed_queue_fatal_next_small),+test=queue_fatal_next $(TBQ_SLOW_WRITE_MEM),$(TB_BASIC),))

# The same rounds, where no ring may fetch once RING_STATUS shows the fatal halt
$(eval $(call top_test,top-fatal-halt,default,$(seed_queue_fatal_halt),+test=queue_fatal_next +fatal_halt_fetch $(TBQ_SLOW_WRITE_MEM),$(TB_BASIC),))
