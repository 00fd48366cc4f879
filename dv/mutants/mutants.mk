# Mutant runs

# Test targets whose mutants run in CI, added as each unit's own tests pass
MUTANT_TARGETS ?= test-prune-l8 test-prune-l4 test-froz test-froz-tables test-froz-uplink test-enc \
	test-dma-random test-dma-errors test-dma-rd-stalled-client test-dma-outstanding \
	test-dma-throughput test-dma-reset test-jobq test-jobq-small test-rrec \
	test-enc-backpressure test-dec-l8 test-dec-l4 test-dec-nodes-l8 test-dec-nodes-l4 \
	test-dec-split-l8 test-dec-split-l4 test-top-dec-mix test-top-enc-mix \
	test-comb test-comb-rand test-top-errors-small test-top-comb-faults test-top-adapt test-top-adapt-seg \
	test-top-abort-wait-comb test-dec-dl-l8 test-dec-dl-l4 test-top-search test-top-search-errors \
	test-top-search-abort test-top-search-errmix test-top-search-abortmix \
	test-rmd test-rmd-random-state test-top-short-codes test-top-short-order test-top-errors-short
MUTANT_JOBS ?= $(NPROC)
MUTANT_FLAGS ?=
MUTANT_RUN  := $(PYTHON) dv/mutants/run.py --work $(BUILD)/mutants --jobs $(MUTANT_JOBS) $(MUTANT_FLAGS)

.PHONY: mutants mutants-all

mutants:
	@$(MUTANT_RUN) --targets "$(MUTANT_TARGETS)"

mutants-all:
	@$(MUTANT_RUN) --all
