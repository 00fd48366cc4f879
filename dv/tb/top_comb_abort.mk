# Late aborts of combining accumulates whose CRC fails

TBC_JOBS := $(TB_JOBS)/comb_abort_late.jobs
TBC_MEM  := +mem_latency=30 +watchdog=40000000 +stall_limit=100000

# Named seeds
seed_comb_abort_late := 801
seed_comb_abort_late_seg := 802

# Abort swept across the end of an accumulate, one codeword and two
$(eval $(call top_test,top-comb-abort-late,default,$(seed_comb_abort_late),+test=comb_abort +comb_late=plain $(TBC_MEM),$(TBC_JOBS),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-comb-abort-late-seg,default,$(seed_comb_abort_late_seg),+test=comb_abort +comb_late=seg $(TBC_MEM),$(TBC_JOBS),$(TB_MODEL_STAMP)))
