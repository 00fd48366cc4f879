# Aborts of jobs that wait behind a busy engine

TBW_JOBS := $(TB_JOBS)/abort_wait.jobs
TBW_MEM  := +mem_latency=40 +mem_stall=25 +mem_reorder=1 +watchdog=2000000 +stall_limit=100000

# Named seeds
seed_abort_behind := 181
seed_abort_behind_small := 182

# Broadcast and DCI encodes behind a long encode, and a short-code decode behind three polar decodes
$(eval $(call top_test,top-abort-behind,default,$(seed_abort_behind),+test=abort_wait $(TBW_MEM),$(TBW_JOBS),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort-behind-small,small,$(seed_abort_behind_small),+test=abort_wait $(TBW_MEM),$(TBW_JOBS),$(TB_MODEL_STAMP)))
