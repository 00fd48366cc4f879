# Aborts, errors and resets of short-code jobs

TBS_JOBS := $(TB_JOBS)/abort_short.jobs
TBS_MEM  := +mem_latency=30 +mem_stall=20 +mem_reorder=1 +watchdog=40000000 +stall_limit=100000

# Named seeds
seed_abort_sweep_short := 171
seed_abort_sweep_short_small := 172
seed_errors_short := 173
seed_errors_short_small := 174
seed_reset_short := 175
seed_reset_short_small := 176

# A test that make test and the soak runs take, but coverage does not, with
# the arguments of top_test
define short_test
TOP_TESTS += test-$(1)
TOP_BUILD_$(1) := $(2)
TOP_SEED_$(1) := $(3)
TOP_ARGS_$(1) := $(4)
TOP_FILES_$(1) := $(5)
TOP_DEPS_$(1) := $(6)
test-$(1): $(6)
	@$$(call tb_join,$$(TB_DIR)/$$@.jobs,$(5))
	@$$(RUN_TEST) $$@ $$(RESULTS) -- $$(call tb_sim,$(3),$$(TB_PARAMS_$(2)) $(4) $(if $(strip $(5)),+jobs=$$(TB_DIR)/$$@.jobs))
endef

# A coarser run that coverage takes in place of a sweep: $(1) name, $(2) build, $(3) seed, $(4) plusargs
define short_coverage_run
TOP_RUNS += $(1)
TOP_BUILD_$(1) := $(2)
TOP_SEED_$(1) := $(3)
TOP_ARGS_$(1) := $(4)
TOP_FILES_$(1) := $(TBS_JOBS)
TOP_DEPS_$(1) := $(TB_MODEL_STAMP)
endef

# Abort sweep over short-code jobs alone and beside polar decodes
TBS_SWEEP := +test=abort_sweep +sweep=short $(TBS_MEM)
$(eval $(call short_test,top-abort-sweep-short,default,$(seed_abort_sweep_short),$(TBS_SWEEP),$(TBS_JOBS),$(TB_MODEL_STAMP)))
$(eval $(call short_test,top-abort-sweep-short-small,small,$(seed_abort_sweep_short_small),$(TBS_SWEEP),$(TBS_JOBS),$(TB_MODEL_STAMP)))
TBS_SWEEP_COARSE := $(TBS_SWEEP) +sweep_step=128 +sweep_fine=1 +sweep_before=4
$(eval $(call short_coverage_run,top-abort-sweep-short-coarse,default,$(seed_abort_sweep_short),$(TBS_SWEEP_COARSE)))
$(eval $(call short_coverage_run,top-abort-sweep-short-coarse-small,small,$(seed_abort_sweep_short_small),$(TBS_SWEEP_COARSE)))

# Read and write errors of short-code jobs
$(eval $(call top_test,top-errors-short,default,$(seed_errors_short),+test=abort_sweep +sweep=short_errors $(TBS_MEM),$(TBS_JOBS),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-errors-short-small,small,$(seed_errors_short_small),+test=abort_sweep +sweep=short_errors $(TBS_MEM),$(TBS_JOBS),$(TB_MODEL_STAMP)))

# Reset in the middle of a short-code job, and the jobs after it
$(eval $(call top_test,top-reset-short,default,$(seed_reset_short),+test=abort_sweep +sweep=short_reset $(TBS_MEM),$(TBS_JOBS),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-reset-short-small,small,$(seed_reset_short_small),+test=abort_sweep +sweep=short_reset $(TBS_MEM),$(TBS_JOBS),$(TB_MODEL_STAMP)))
