# Directed aborts of sequencer states and the abort sweeps of adaptive decodes

TBA_STATES := $(TB_JOBS)/abort_states.jobs
TBA_MEM := +mem_latency=30 +watchdog=20000000 +stall_limit=100000

# Named seeds
seed_abort_held := 151
seed_abort_held_small := 152
seed_abort_wait := 153
seed_abort_wait_small := 154
seed_abort_wait_comb := 160
seed_abort_rr_start := 155
seed_abort_rr_start_small := 156
seed_abort_prefetch_enc := 157
seed_abort_adapt := 158
seed_abort_adapt_small := 159
seed_abort_adapt_seg := 161
seed_abort_adapt_seg_small := 162
seed_abort_adapt_comb := 163

# Segmented job with its second codeword read late: first codeword decoding, in traceback and held
$(eval $(call top_test,top-abort-held,default,$(seed_abort_held),+test=abort_sweep +sweep=seg_held $(TBA_MEM),$(TBA_STATES),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort-held-small,small,$(seed_abort_held_small),+test=abort_sweep +sweep=seg_held $(TBA_MEM),$(TBA_STATES),$(TB_MODEL_STAMP)))

# Plain decode ahead with its result write held: first codeword full, second waiting for a slot and filling
$(eval $(call top_test,top-abort-wait,default,$(seed_abort_wait),+test=abort_sweep +sweep=seg_wait $(TBA_MEM),$(TBA_STATES),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort-wait-small,small,$(seed_abort_wait_small),+test=abort_sweep +sweep=seg_wait $(TBA_MEM),$(TBA_STATES),$(TB_MODEL_STAMP)))

# The same aborts of a segmented job that combines on context 7, each run
# reposting it, so that a context left busy stops the next run
$(eval $(call top_test,top-abort-wait-comb,default,$(seed_abort_wait_comb),+test=abort_sweep +sweep=seg_wait +sweep_seg=abort_states_segmented_comb_leaf +sweep_plain=abort_states_plain_leaf $(TBA_MEM),$(TBA_STATES),$(TB_MODEL_STAMP)))

# Every cycle before the first input read of a plain decode
$(eval $(call top_test,top-abort-rr-start,default,$(seed_abort_rr_start),+test=abort_sweep +sweep=rr_start $(TBA_MEM),$(TBA_STATES),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort-rr-start-small,small,$(seed_abort_rr_start_small),+test=abort_sweep +sweep=rr_start $(TBA_MEM),$(TBA_STATES),$(TB_MODEL_STAMP)))

# Prefetch of stored sums answered late beside an encode, then aborted
$(eval $(call top_test,top-abort-prefetch-enc,default,$(seed_abort_prefetch_enc),+test=abort_sweep +sweep=prefetch_enc $(TBA_MEM),$(TB_JOBS)/abort_prefetch.jobs,$(TB_MODEL_STAMP)))

# Aborts swept across an adaptive decode whose first pass fails
$(eval $(call top_test,top-abort-adapt,default,$(seed_abort_adapt),+test=abort_sweep +sweep=adapt $(TBA_MEM),$(TB_JOBS)/abort_adapt.jobs,$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort-adapt-small,small,$(seed_abort_adapt_small),+test=abort_sweep +sweep=adapt $(TBA_MEM),$(TB_JOBS)/abort_adapt.jobs,$(TB_MODEL_STAMP)))

# Aborts swept across a segmented adaptive decode whose two codewords both retry, with a decode behind it
TBA_ADAPT_SEG := +test=abort_sweep +sweep=adapt_seg +sweep_step=32 +sweep_fine=4
$(eval $(call top_test,top-abort-adapt-seg,default,$(seed_abort_adapt_seg),$(TBA_ADAPT_SEG) $(TBA_MEM),$(TB_JOBS)/abort_adapt_seg.jobs,$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort-adapt-seg-small,small,$(seed_abort_adapt_seg_small),$(TBA_ADAPT_SEG) $(TBA_MEM),$(TB_JOBS)/abort_adapt_seg.jobs,$(TB_MODEL_STAMP)))

# Aborts swept across an adaptive accumulate, each followed by a job on its context
$(eval $(call top_test,top-abort-adapt-comb,default,$(seed_abort_adapt_comb),+test=abort_sweep +sweep=adapt_comb $(TBA_MEM),$(TB_JOBS)/abort_adapt_comb.jobs,$(TB_MODEL_STAMP)))

# Coarser runs of the adaptive sweeps, which the coverage build runs in their place:
# $(1) name, $(2) build, $(3) seed, $(4) plusargs, $(5) job file
define abort_coverage_run
TOP_RUNS += $(1)
TOP_BUILD_$(1) := $(2)
TOP_SEED_$(1) := $(3)
TOP_ARGS_$(1) := $(4) $(TBA_MEM)
TOP_FILES_$(1) := $(TB_JOBS)/$(5)
TOP_DEPS_$(1) := $(TB_MODEL_STAMP)
endef
TBA_ADAPT_COARSE := +test=abort_sweep +sweep=adapt +sweep_only=abort_adapt_l1 +sweep_step=64 +sweep_fine=2 +sweep_before=32
TBA_ADAPT_SEG_COARSE := +test=abort_sweep +sweep=adapt_seg +sweep_step=512 +sweep_fine=0 +sweep_before=20
TBA_ADAPT_COMB_COARSE := +test=abort_sweep +sweep=adapt_comb +sweep_step=128 +sweep_fine=1 +sweep_before=16
$(eval $(call abort_coverage_run,top-abort-adapt-coarse,default,$(seed_abort_adapt),$(TBA_ADAPT_COARSE),abort_adapt.jobs))
$(eval $(call abort_coverage_run,top-abort-adapt-coarse-small,small,$(seed_abort_adapt_small),$(TBA_ADAPT_COARSE),abort_adapt.jobs))
$(eval $(call abort_coverage_run,top-abort-adapt-seg-coarse,default,$(seed_abort_adapt_seg),$(TBA_ADAPT_SEG_COARSE),abort_adapt_seg.jobs))
$(eval $(call abort_coverage_run,top-abort-adapt-seg-coarse-small,small,$(seed_abort_adapt_seg_small),$(TBA_ADAPT_SEG_COARSE),abort_adapt_seg.jobs))
$(eval $(call abort_coverage_run,top-abort-adapt-comb-coarse,default,$(seed_abort_adapt_comb),$(TBA_ADAPT_COMB_COARSE),abort_adapt_comb.jobs))
