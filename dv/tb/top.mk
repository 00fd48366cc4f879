# Top-level tests

TB_DIR    := $(BUILD)/tb
TB_JOBS   := $(TB_DIR)/jobs
TB_CASES  := dv/tests/cases
TB_CHECKERS ?= $(sort $(wildcard dv/checkers/*.sv))
TB_FILES  := -Irtl -f $(RTL_F) $(MODELS_V) dv/bfm/ogc_axi_mem.sv $(TB_CHECKERS) dv/tb/tb_top.sv
TB_SMALL  := -GENABLE_ENC=0 -GENABLE_COMB=0 -GMAX_L=4
TB_STRESS := +mem_latency=40 +mem_stall=25 +mem_reorder=1

# Simulate from a random start state: $(1) seed, $(2) plusargs and parameters
tb_sim = $(call sim_run,$(TB_FILES) $(call sim_rand_state,$(1),ogc_top) +seed=$(1) $(2),tb_top,$(1))

# Model job files, written once for every test that needs them
TB_MODEL_STAMP := $(TB_JOBS)/.written
$(TB_MODEL_STAMP): dv/model/gen_jobs.py $(wildcard dv/model/ogcmodel/*.py) $(wildcard $(TB_CASES)/*.txt) \
                   $(wildcard $(TB_CASES)/*.steps)
	@echo "[tb] writing job files with the reference model"
	@mkdir -p $(TB_DIR)
	@$(PYTHON) dv/model/gen_jobs.py $(TB_JOBS) >$(TB_DIR)/gen_jobs.log 2>&1 || (tail -5 $(TB_DIR)/gen_jobs.log; false)
	@touch $@

# Join job files into one per test: $(1) test, $(2) files
tb_join = mkdir -p $(TB_DIR) && cat $(2) >$(TB_DIR)/$(1).jobs

TOP_TESTS += test-top-regs
test-top-regs:
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,101,+test=regs +jobs=$(TB_CASES)/invalid_descriptors.jobs)

TOP_TESTS += test-top-regs-small
test-top-regs-small:
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,102,$(TB_SMALL) +test=regs +jobs=$(TB_CASES)/invalid_descriptors.jobs)

TOP_TESTS += test-top-zero
test-top-zero:
	@$(call tb_join,$@,$(TB_CASES)/invalid_descriptors.jobs $(TB_CASES)/zero_codewords.jobs)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,103,+test=jobs +jobs=$(TB_DIR)/$@.jobs $(TB_STRESS))

TOP_TESTS += test-top-zero-small
test-top-zero-small:
	@$(call tb_join,$@,$(TB_CASES)/invalid_descriptors.jobs $(TB_CASES)/zero_codewords.jobs)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,104,$(TB_SMALL) +test=jobs +jobs=$(TB_DIR)/$@.jobs $(TB_STRESS))

# Two-codeword segmentation
TOP_TESTS += test-top-seg
test-top-seg:
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,120,+test=jobs +jobs=$(TB_CASES)/segmented_codewords.jobs $(TB_STRESS))

TOP_TESTS += test-top-reset
test-top-reset:
	@$(call tb_join,$@,$(TB_CASES)/invalid_descriptors.jobs $(TB_CASES)/zero_codewords.jobs)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,105,+test=reset +jobs=$(TB_DIR)/$@.jobs $(TB_STRESS))

TOP_TESTS += test-top-reset-small
test-top-reset-small:
	@$(call tb_join,$@,$(TB_CASES)/invalid_descriptors.jobs $(TB_CASES)/zero_codewords.jobs)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,106,$(TB_SMALL) +test=reset +jobs=$(TB_DIR)/$@.jobs $(TB_STRESS))

TOP_TESTS += test-top-dec-mix
test-top-dec-mix: $(TB_MODEL_STAMP)
	@$(call tb_join,$@,$(TB_JOBS)/decode_directed.jobs $(TB_JOBS)/random_decode.jobs)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,107,+test=jobs +jobs=$(TB_DIR)/$@.jobs $(TB_STRESS))

TOP_TESTS += test-top-enc-mix
test-top-enc-mix: $(TB_MODEL_STAMP)
	@$(call tb_join,$@,$(TB_JOBS)/encode_directed.jobs $(TB_JOBS)/random_encode.jobs $(TB_JOBS)/invalid_directed.jobs $(TB_JOBS)/random_invalid.jobs)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,108,+test=jobs +jobs=$(TB_DIR)/$@.jobs $(TB_STRESS) +ring_mode=spread)

TOP_TESTS += test-top-mix-small
test-top-mix-small: $(TB_MODEL_STAMP)
	@$(call tb_join,$@,$(TB_JOBS)/decode_directed.jobs $(TB_JOBS)/encode_directed.jobs $(TB_JOBS)/invalid_directed.jobs $(TB_JOBS)/random_decode.jobs)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,109,$(TB_SMALL) +test=jobs +jobs=$(TB_DIR)/$@.jobs $(TB_STRESS))

TOP_TESTS += test-top-errors
test-top-errors: $(TB_MODEL_STAMP)
	@$(call tb_join,$@,$(TB_CASES)/zero_codewords.jobs $(TB_JOBS)/random_encode.jobs $(TB_JOBS)/random_invalid.jobs)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,110,+test=jobs +jobs=$(TB_DIR)/$@.jobs $(TB_STRESS) +err_read=15 +err_write=15 +err_fetch=5 +ring_mode=spread)

TOP_TESTS += test-top-abort
test-top-abort: $(TB_MODEL_STAMP)
	@$(call tb_join,$@,$(TB_CASES)/zero_codewords.jobs $(TB_JOBS)/random_encode.jobs)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,111,+test=jobs +jobs=$(TB_DIR)/$@.jobs $(TB_STRESS) +abort=20 +toggle=10 +ring_mode=spread)

TOP_TESTS += test-top-fatal
test-top-fatal:
	@$(call tb_join,$@,$(TB_CASES)/invalid_descriptors.jobs $(TB_CASES)/zero_codewords.jobs)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,112,+test=fatal +jobs=$(TB_DIR)/$@.jobs $(TB_STRESS))

TOP_TESTS += test-top-review
test-top-review: $(TB_MODEL_STAMP)
	@$(call tb_join,$@,$(TB_CASES)/review_cases.jobs)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,113,+test=review +ring_mode=one +jobs=$(TB_DIR)/$@.jobs $(TB_STRESS))

TOP_TESTS += test-top-latency
test-top-latency: $(TB_MODEL_STAMP)
	@$(call tb_join,$@,$(TB_CASES)/zero_latency.jobs $(TB_JOBS)/top_latency.jobs)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,114,+test=latency +jobs=$(TB_DIR)/$@.jobs +ring_mode=one)

TOP_TESTS += test-top-load
test-top-load: $(TB_MODEL_STAMP)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,115,+test=load +jobs=$(TB_JOBS)/top_load.jobs +mem_stall=20 +watchdog=1000000)

TOP_TESTS += test-top-errors-small
test-top-errors-small: $(TB_MODEL_STAMP)
	@$(call tb_join,$@,$(TB_CASES)/zero_codewords.jobs $(TB_JOBS)/random_decode.jobs $(TB_JOBS)/random_invalid.jobs)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,116,$(TB_SMALL) +test=jobs +jobs=$(TB_DIR)/$@.jobs $(TB_STRESS) +err_read=15 +err_write=15 +err_fetch=5 +ring_mode=spread)

# Model jobs that combine or segment, on their own so that the mixes above stay clean
TOP_TESTS += test-top-landing
test-top-landing: $(TB_MODEL_STAMP)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,129,+test=jobs +jobs=$(TB_JOBS)/landing_switches.jobs $(TB_STRESS))

TOP_TESTS += test-top-landing-small
test-top-landing-small: $(TB_MODEL_STAMP)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,128,$(TB_SMALL) +test=jobs +jobs=$(TB_JOBS)/landing_switches.jobs $(TB_STRESS))

# Combining registers and context readback at reset, both builds
TOP_TESTS += test-top-comb-regs
test-top-comb-regs:
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,132,+test=comb_regs)

TOP_TESTS += test-top-comb-regs-small
test-top-comb-regs-small:
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,133,$(TB_SMALL) +test=comb_regs)

# Soft combining over several transmissions, between plain decodes and encodes
TOP_TESTS += test-top-comb
test-top-comb: $(TB_MODEL_STAMP)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,130,+test=steps +jobs=$(TB_JOBS)/comb_transmissions.jobs $(TB_STRESS))

TOP_TESTS += test-top-comb-small
test-top-comb-small: $(TB_MODEL_STAMP)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,131,$(TB_SMALL) +test=steps +jobs=$(TB_JOBS)/comb_transmissions.jobs $(TB_STRESS))

# Context rules: busy wait, pass frees, fail keeps, mismatch, invalid context, timeout, readback
TOP_TESTS += test-top-comb-rules
test-top-comb-rules: $(TB_MODEL_STAMP)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,134,+test=steps +jobs=$(TB_JOBS)/comb_rules.jobs $(TB_STRESS))

# Segmented decodes, and segmented combining on contexts 30 and 31
TOP_TESTS += test-top-seg-comb
test-top-seg-comb: $(TB_MODEL_STAMP)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,135,+test=steps +jobs=$(TB_JOBS)/seg_decodes.jobs $(TB_STRESS))

TOP_TESTS += test-top-seg-comb-small
test-top-seg-comb-small: $(TB_MODEL_STAMP)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,136,$(TB_SMALL) +test=steps +jobs=$(TB_JOBS)/seg_decodes.jobs $(TB_STRESS))

# Segmented jobs queued behind a job that waits for a busy context
TOP_TESTS += test-top-comb-wait-seg
test-top-comb-wait-seg: $(TB_MODEL_STAMP)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,137,+test=steps +jobs=$(TB_JOBS)/comb_wait_seg.jobs $(TB_STRESS))

# Accumulate with N = 1,024 and E = 8,192 beside other readers, memory stalling
TOP_TESTS += test-top-comb-stall
test-top-comb-stall: $(TB_MODEL_STAMP)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,138,+test=steps +jobs=$(TB_JOBS)/comb_stall.jobs +mem_latency=60 +mem_stall=60 +mem_reorder=1 +ring_log2=2)

# Read and write errors, aborts and a reset on the stored sums
TOP_TESTS += test-top-comb-faults
test-top-comb-faults: $(TB_MODEL_STAMP)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,139,+test=steps +jobs=$(TB_JOBS)/comb_faults.jobs $(TB_STRESS))

# Slot tick past 2^16, with a context aging across the wrap
TOP_TESTS += test-top-comb-tick-wrap
test-top-comb-tick-wrap: $(TB_MODEL_STAMP)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call tb_sim,140,+test=steps +jobs=$(TB_JOBS)/comb_tick_wrap.jobs +watchdog=3000000)

# Build the testbench with Verilator for coverage; run it with +test and the plusargs above
.PHONY: tb-verilate
tb-verilate:
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps --output-split 30000 \
	  $(TB_FILES) --top-module tb_top -Mdir $(TB_DIR)/verilator -j 2
