# Directed aborts of sequencer states and the abort sweep of adaptive decodes

TBA_STATES := $(TB_JOBS)/abort_states.jobs
TBA_MEM := +mem_latency=30 +watchdog=20000000 +stall_limit=100000

# Named seeds
seed_abort_held := 151
seed_abort_held_small := 152
seed_abort_wait := 153
seed_abort_wait_small := 154
seed_abort_rr_start := 155
seed_abort_rr_start_small := 156
seed_abort_prefetch_enc := 157
seed_abort_adapt := 158
seed_abort_adapt_small := 159

# Segmented job with its second codeword read late: first codeword decoding, in traceback and held
$(eval $(call top_test,top-abort-held,default,$(seed_abort_held),+test=abort_sweep +sweep=seg_held $(TBA_MEM),$(TBA_STATES),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort-held-small,small,$(seed_abort_held_small),+test=abort_sweep +sweep=seg_held $(TBA_MEM),$(TBA_STATES),$(TB_MODEL_STAMP)))

# Plain decode ahead with its result write held: first codeword full, second waiting for a slot and filling
$(eval $(call top_test,top-abort-wait,default,$(seed_abort_wait),+test=abort_sweep +sweep=seg_wait $(TBA_MEM),$(TBA_STATES),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort-wait-small,small,$(seed_abort_wait_small),+test=abort_sweep +sweep=seg_wait $(TBA_MEM),$(TBA_STATES),$(TB_MODEL_STAMP)))

# Every cycle before the first input read of a plain decode
$(eval $(call top_test,top-abort-rr-start,default,$(seed_abort_rr_start),+test=abort_sweep +sweep=rr_start $(TBA_MEM),$(TBA_STATES),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort-rr-start-small,small,$(seed_abort_rr_start_small),+test=abort_sweep +sweep=rr_start $(TBA_MEM),$(TBA_STATES),$(TB_MODEL_STAMP)))

# Prefetch of stored sums answered late beside an encode, then aborted
$(eval $(call top_test,top-abort-prefetch-enc,default,$(seed_abort_prefetch_enc),+test=abort_sweep +sweep=prefetch_enc $(TBA_MEM),$(TB_JOBS)/abort_prefetch.jobs,$(TB_MODEL_STAMP)))
