# Late aborts of combining accumulates whose CRC fails

TBC_JOBS := $(TB_JOBS)/comb_abort_late.jobs
TBC_MEM  := +mem_latency=30 +watchdog=40000000 +stall_limit=100000

# Named seeds
seed_comb_abort_late := 801
seed_comb_abort_late_seg := 802

# A test that make test takes and the coverage build does not, because a
# sweep of a few million cycles runs far slower there: $(1) name without
# "test-", $(2) build, $(3) seed, $(4) plusargs
define comb_abort_test
TOP_TESTS += test-$(1)
TOP_BUILD_$(1) := $(2)
TOP_SEED_$(1) := $(3)
TOP_ARGS_$(1) := $(4)
TOP_FILES_$(1) := $(TBC_JOBS)
TOP_DEPS_$(1) := $(TB_MODEL_STAMP)
test-$(1): $(TB_MODEL_STAMP)
	@$$(call tb_join,$$(TB_DIR)/$$@.jobs,$(TBC_JOBS))
	@$$(RUN_TEST) $$@ $$(RESULTS) -- $$(call tb_sim,$(3),$$(TB_PARAMS_$(2)) $(4) +jobs=$$(TB_DIR)/$$@.jobs)
endef

# Abort swept across the end of an accumulate, one codeword and two
$(eval $(call comb_abort_test,top-comb-abort-late,default,$(seed_comb_abort_late),+test=comb_abort +comb_late=plain $(TBC_MEM)))
$(eval $(call comb_abort_test,top-comb-abort-late-seg,default,$(seed_comb_abort_late_seg),+test=comb_abort +comb_late=seg $(TBC_MEM)))
