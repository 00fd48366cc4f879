# Top-level tests of search jobs

TBS_CASES := $(wildcard $(TB_CASES)/search_*.srch)
TBS_MEM := +mem_latency=30 +watchdog=20000000 +stall_limit=200000

# Search job files, written by the reference model
TB_SEARCH_STAMP := $(TB_JOBS)/.search_written
$(TB_SEARCH_STAMP): dv/model/gen_search_jobs.py dv/model/gen_jobs.py $(wildcard dv/model/ogcmodel/*.py) $(TBS_CASES)
	@echo "[tb] writing search job files with the reference model"
	@mkdir -p $(TB_JOBS)
	@$(PYTHON) dv/model/gen_search_jobs.py $(TB_JOBS) >$(TB_DIR)/gen_search_jobs.log 2>&1 || (tail -5 $(TB_DIR)/gen_search_jobs.log; false)
	@touch $@

TBS_DIRECTED := $(addprefix $(TB_JOBS)/,search_loopback.jobs search_nested.jobs search_noise.jobs search_invalid.jobs)

# Named seeds
seed_search := 601
seed_search_small := 602
seed_search_mixed := 603
seed_search_mixed_small := 604
seed_search_loop := 605
seed_search_errors := 606
seed_search_errors_small := 607
seed_search_abort := 608
seed_search_abort_small := 609
seed_search_reset := 610
seed_search_reset_small := 611
seed_search_mix := 612
seed_search_mix_small := 613
seed_search_errmix := 614
seed_search_abortmix := 615
seed_search_cycles := 616
seed_search_stop_step := 617

# The small build has no search, so its tests run the same job streams and expect every search job to
# complete INVALID with no data touched and the search counters at 0

# Loopback of py3gpp DCIs at every level, nested candidates, noise-only entries and the INVALID rules,
# each with and without FULL where the job list says so
$(eval $(call top_test,top-search,default,$(seed_search),+test=jobs $(TB_STRESS),$(TBS_DIRECTED),$(TB_SEARCH_STAMP)))
$(eval $(call top_test,top-search-small,small,$(seed_search_small),+test=jobs $(TB_STRESS),$(TBS_DIRECTED),$(TB_SEARCH_STAMP)))

# Fourteen entries of mixed sizes and levels at every list size, with and without LEAF
$(eval $(call top_test,top-search-mixed,default,$(seed_search_mixed),+test=jobs $(TB_STRESS),$(TB_JOBS)/search_mixed.jobs,$(TB_SEARCH_STAMP)))
$(eval $(call top_test,top-search-mixed-small,small,$(seed_search_mixed_small),+test=jobs $(TB_STRESS),$(TB_JOBS)/search_mixed.jobs,$(TB_SEARCH_STAMP)))

# Loopback through the block's own encoder
$(eval $(call top_test,top-search-loop,default,$(seed_search_loop),+test=search_loop $(TB_STRESS),$(TB_JOBS)/search_loop.jobs,$(TB_SEARCH_STAMP)))

# A read error on each entry of the short lists and a write error on each hit record, and in the small build
# the same errors armed and never met
$(eval $(call top_test,top-search-errors,default,$(seed_search_errors),+test=search_errors $(TBS_MEM),$(TB_JOBS)/search_errors.jobs,$(TB_SEARCH_STAMP)))
$(eval $(call top_test,top-search-errors-small,small,$(seed_search_errors_small),+test=search_errors $(TBS_MEM),$(TB_JOBS)/search_errors.jobs,$(TB_SEARCH_STAMP)))

# Aborts swept over the short lists, and a reset in mid-search
$(eval $(call top_test,top-search-abort,default,$(seed_search_abort),+test=search_abort +sweep_points=30 $(TBS_MEM),$(TB_JOBS)/search_errors.jobs,$(TB_SEARCH_STAMP)))
$(eval $(call top_test,top-search-abort-small,small,$(seed_search_abort_small),+test=search_abort $(TBS_MEM),$(TB_JOBS)/search_errors.jobs,$(TB_SEARCH_STAMP)))
$(eval $(call top_test,top-search-reset,default,$(seed_search_reset),+test=reset $(TB_STRESS),$(TB_CASES)/invalid_descriptors.jobs $(TB_JOBS)/search_random.jobs,$(TB_SEARCH_STAMP)))
$(eval $(call top_test,top-search-reset-small,small,$(seed_search_reset_small),+test=reset $(TB_STRESS) +jobs2=$(TB_JOBS)/search_random.jobs,$(TB_CASES)/invalid_descriptors.jobs,$(TB_SEARCH_STAMP)))

# Random searches beside decodes and encodes, with errors, and with aborts and ring toggles
$(eval $(call top_test,top-search-mix,default,$(seed_search_mix),+test=jobs $(TB_STRESS) +ring_mode=spread,$(addprefix $(TB_JOBS)/,search_random.jobs random_decode.jobs random_encode.jobs random_short.jobs),$(TB_SEARCH_STAMP) $(TB_MODEL_STAMP)))
$(eval $(call top_test,top-search-mix-small,small,$(seed_search_mix_small),+test=jobs $(TB_STRESS) +ring_mode=spread,$(addprefix $(TB_JOBS)/,search_random.jobs random_decode.jobs random_short.jobs),$(TB_SEARCH_STAMP) $(TB_MODEL_STAMP)))
$(eval $(call top_test,top-search-errmix,default,$(seed_search_errmix),+test=jobs $(TB_STRESS) $(TB_ERRORS),$(addprefix $(TB_JOBS)/,search_random.jobs random_encode.jobs),$(TB_SEARCH_STAMP) $(TB_MODEL_STAMP)))
$(eval $(call top_test,top-search-abortmix,default,$(seed_search_abortmix),+test=jobs $(TB_STRESS) +abort=20 +toggle=10 +ring_mode=spread,$(addprefix $(TB_JOBS)/,search_random.jobs random_decode.jobs),$(TB_SEARCH_STAMP) $(TB_MODEL_STAMP)))

# Noise entries at L = 1 that stop early in the cycle of a single step: each list completes as the model
# says, and the node checker counts at least one such step in each
$(eval $(call top_test,top-search-stop-step,default,$(seed_search_stop_step),+test=search_stop_step $(TBS_MEM),$(TB_JOBS)/search_stop_step.jobs,$(TB_SEARCH_STAMP)))

# Figures: cycles of one entry at N = 512 with K = 164 and 64, and mean cycles of noise-only entries at every
# list size, with and without FULL
$(eval $(call top_test,top-search-cycles,default,$(seed_search_cycles),+test=search_cycles +ring_mode=one,$(TB_JOBS)/search_figures.jobs,$(TB_SEARCH_STAMP)))
