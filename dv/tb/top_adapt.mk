# Top-level tests of adaptive list size

TBA_OVERLAP_MEM := +mem_latency=30 +mem_stall=0

# Named seeds
seed_adapt := 401
seed_adapt_small := 402
seed_adapt_seg := 403
seed_adapt_seg_small := 404
seed_adapt_comb := 405
seed_adapt_overlap := 406
seed_adapt_overlap_small := 407
seed_adapt_write_err := 408
seed_adapt_write_err_small := 409
seed_adapt_comb_busy := 410

# Decodes at L = 1, 2, 4 and MAX_L with their twins, encodes with bit 11, CNT_RETRY and LAST_DEC_CYCLES
$(eval $(call top_test,top-adapt,default,$(seed_adapt),+test=adapt +lone $(TB_STRESS),$(TB_JOBS)/adapt_decodes.jobs,$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-adapt-small,small,$(seed_adapt_small),+test=adapt +lone $(TB_STRESS),$(TB_JOBS)/adapt_decodes.jobs,$(TB_MODEL_STAMP)))

# Segmented jobs retrying the first codeword, the second, both and neither
$(eval $(call top_test,top-adapt-seg,default,$(seed_adapt_seg),+test=adapt $(TB_STRESS),$(TB_JOBS)/adapt_segmented.jobs,$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-adapt-seg-small,small,$(seed_adapt_seg_small),+test=adapt $(TB_STRESS),$(TB_JOBS)/adapt_segmented.jobs,$(TB_MODEL_STAMP)))

# Combining contexts kept and freed by the final verdict
$(eval $(call top_test,top-adapt-comb,default,$(seed_adapt_comb),+test=steps $(TB_STRESS),$(TB_JOBS)/adapt_comb.jobs,$(TB_MODEL_STAMP)))

# Context registers polled through both passes of retried combining jobs
$(eval $(call top_test,top-adapt-comb-busy,default,$(seed_adapt_comb_busy),+test=steps $(TB_STRESS),$(TB_JOBS)/adapt_comb_busy.jobs,$(TB_MODEL_STAMP)))

# LLR reads of the next decode during a second pass
$(eval $(call top_test,top-adapt-overlap,default,$(seed_adapt_overlap),+test=adapt_overlap $(TBA_OVERLAP_MEM),$(TB_JOBS)/adapt_overlap.jobs,$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-adapt-overlap-small,small,$(seed_adapt_overlap_small),+test=adapt_overlap $(TBA_OVERLAP_MEM),$(TB_JOBS)/adapt_overlap.jobs,$(TB_MODEL_STAMP)))

# Payload writes answered with an error after a retry
$(eval $(call top_test,top-adapt-write-err,default,$(seed_adapt_write_err),+test=adapt_write_err $(TB_STRESS),$(TB_JOBS)/adapt_write_err.jobs,$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-adapt-write-err-small,small,$(seed_adapt_write_err_small),+test=adapt_write_err $(TB_STRESS),$(TB_JOBS)/adapt_write_err.jobs,$(TB_MODEL_STAMP)))
