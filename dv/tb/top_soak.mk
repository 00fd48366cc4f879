# Soak runs of the top-level tests over many seeds, outside CI

SOAK_DIR     := $(BUILD)/soak
SOAK_SEEDS   ?= $(shell seq 301 320)
SOAK_TIMEOUT ?= 3600
# The segmented sweeps take about five minutes a run, so they go last
SOAK_TESTS   ?= top-abort top-abort-dec top-abort-sweep-enc top-abort-sweep-dec top-abort-sweep-dec-small \
                top-abort-sweep-spill top-abort-fetch top-abort-fetch-small top-errors top-errors-small top-reset top-reset-small top-load \
                top-adapt top-adapt-small top-abort-adapt top-abort-adapt-small top-fatal-next top-fatal-next-small \
                top-node-wide top-node-wide-small top-node-wide-pc top-reset-leaf top-abort-sweep-decleaf \
                top-search-mix top-search-mix-small top-search-errmix top-search-abortmix top-search-reset \
                top-search-reset-small top-search-errors top-search-abort top-search-abort-small \
                top-short-codes top-short-codes-small top-short-invalid top-short-invalid-small top-short-order \
                top-short-order-small \
                top-abort-sweep-short top-abort-sweep-short-small top-errors-short top-errors-short-small \
                top-reset-short top-reset-short-small \
                top-abort-adapt-seg top-abort-adapt-seg-small top-abort-adapt-comb top-abort-seg top-abort-seg-small
SOAK_RUNS    :=

# One run of a declared top-level test with another seed: $(1) name without "test-", $(2) seed
define soak_run
SOAK_RUNS += soak-$(1)-seed$(2)
soak-$(1)-seed$(2): $(TOP_DEPS_$(1))
	@$$(call tb_join,$$(SOAK_DIR)/$(1)-seed$(2).jobs,$(TOP_FILES_$(1)))
	@$$(RUN_TEST) $(1)-seed$(2) $$(SOAK_DIR) -- timeout $$(SOAK_TIMEOUT) $$(call tb_sim,$(2),$$(TB_PARAMS_$(TOP_BUILD_$(1))) $(TOP_ARGS_$(1)) $(if $(strip $(TOP_FILES_$(1))),+jobs=$$(SOAK_DIR)/$(1)-seed$(2).jobs))
endef

$(foreach test,$(SOAK_TESTS),$(foreach seed,$(SOAK_SEEDS),$(eval $(call soak_run,$(test),$(seed)))))

.PHONY: soak $(SOAK_RUNS)

soak:
	@rm -rf $(SOAK_DIR)
	@$(MAKE) --no-print-directory -k $(SOAK_RUNS); true
	@dv/scripts/soak_summary.sh $(SOAK_DIR) "$(SOAK_TESTS)" "$(SOAK_SEEDS)"
