# Top-level tests

TB_DIR    := $(BUILD)/tb
TB_JOBS   := $(TB_DIR)/jobs
TB_CASES  := dv/tests/cases
# The node checkers bind to the node datapath of ogc_dec, so they are compiled,
# and the testbench reads them, only when the RTL has ogc_dec_node
TB_NODE_CHECKERS := dv/checkers/ogc_cover_node.sv dv/checkers/ogc_node_mon.sv
TB_NODE_ON := $(wildcard rtl/dec/ogc_dec_node.v)
TB_CHECKERS ?= $(filter-out $(TB_NODE_CHECKERS),$(sort $(wildcard dv/checkers/*.sv))) $(if $(TB_NODE_ON),$(TB_NODE_CHECKERS))
TB_FILES  := -Irtl -f $(RTL_F) $(MODELS_V) dv/bfm/ogc_axi_mem.sv $(if $(TB_NODE_ON),$(call sim_define,OGC_NODE_CHECKERS)) \
             $(TB_CHECKERS) dv/tb/tb_top.sv
TB_SMALL  := -GENABLE_ENC=0 -GENABLE_COMB=0 -GMAX_L=4
TB_PARAMS_default :=
TB_PARAMS_small   := $(TB_SMALL)
TB_STRESS := +mem_latency=40 +mem_stall=25 +mem_reorder=1
TB_ERRORS := +err_read=15 +err_write=15 +err_fetch=5 +ring_mode=spread

# Simulate from a random start state: $(1) seed, $(2) plusargs and parameters
tb_sim = $(call sim_run,$(TB_FILES) $(call sim_rand_state,$(1),ogc_top) +seed=$(1) $(2),tb_top,$(1))

# Model job files, written once for every test that needs them
TB_MODEL_STAMP := $(TB_JOBS)/.written
$(TB_MODEL_STAMP): dv/model/gen_jobs.py dv/model/gen_search_jobs.py $(wildcard dv/model/ogcmodel/*.py) \
                   $(wildcard $(TB_CASES)/*.txt) \
                   $(wildcard $(TB_CASES)/*.steps)
	@echo "[tb] writing job files with the reference model"
	@mkdir -p $(TB_DIR)
	@$(PYTHON) dv/model/gen_jobs.py $(TB_JOBS) >$(TB_DIR)/gen_jobs.log 2>&1 || (tail -5 $(TB_DIR)/gen_jobs.log; false)
	@touch $@

# Join job files into one per run: $(1) output file, $(2) job files
tb_join = mkdir -p $(dir $(1)) && $(if $(strip $(2)),cat $(2),true) >$(1)

# Declare one top-level test, which coverage also runs: $(1) name without
# "test-", $(2) build (default or small), $(3) seed, $(4) plusargs, $(5) job
# files, $(6) prerequisites that write them
define top_test
TOP_TESTS += test-$(1)
TOP_RUNS += $(1)
TOP_BUILD_$(1) := $(2)
TOP_SEED_$(1) := $(3)
TOP_ARGS_$(1) := $(4)
TOP_FILES_$(1) := $(5)
TOP_DEPS_$(1) := $(6)
test-$(1): $(6)
	@$$(call tb_join,$$(TB_DIR)/$$@.jobs,$(5))
	@$$(RUN_TEST) $$@ $$(RESULTS) -- $$(call tb_sim,$(3),$$(TB_PARAMS_$(2)) $(4) $(if $(strip $(5)),+jobs=$$(TB_DIR)/$$@.jobs))
endef

TB_BASIC := $(TB_CASES)/invalid_descriptors.jobs $(TB_CASES)/zero_codewords.jobs

# Short-code jobs in the random abort and reset mixes
TB_SHORT_MIX := $(TB_JOBS)/abort_short_mix.jobs

# Registers, hand-worked jobs, reset and fatal error
$(eval $(call top_test,top-regs,default,101,+test=regs,$(TB_CASES)/invalid_descriptors.jobs,))
$(eval $(call top_test,top-regs-small,small,102,+test=regs,$(TB_CASES)/invalid_descriptors.jobs,))
$(eval $(call top_test,top-zero,default,103,+test=jobs $(TB_STRESS),$(TB_BASIC),))
$(eval $(call top_test,top-zero-small,small,104,+test=jobs $(TB_STRESS),$(TB_BASIC),))
$(eval $(call top_test,top-reset,default,105,+test=reset $(TB_STRESS),$(TB_BASIC) $(TB_SHORT_MIX),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-reset-small,small,106,+test=reset $(TB_STRESS),$(TB_BASIC) $(TB_SHORT_MIX),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-fatal,default,112,+test=fatal $(TB_STRESS),$(TB_BASIC),))

# Two-codeword segmentation, hand-worked
$(eval $(call top_test,top-seg,default,120,+test=jobs $(TB_STRESS),$(TB_CASES)/segmented_codewords.jobs,))

# Model job mixes, errors and aborts
$(eval $(call top_test,top-dec-mix,default,107,+test=jobs $(TB_STRESS),$(addprefix $(TB_JOBS)/,decode_directed.jobs random_decode.jobs random_short.jobs),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-enc-mix,default,108,+test=jobs $(TB_STRESS) +ring_mode=spread,$(addprefix $(TB_JOBS)/,encode_directed.jobs random_encode.jobs invalid_directed.jobs random_invalid.jobs random_short.jobs random_invalid_short.jobs),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-mix-small,small,109,+test=jobs $(TB_STRESS),$(addprefix $(TB_JOBS)/,decode_directed.jobs encode_directed.jobs invalid_directed.jobs random_decode.jobs random_short.jobs random_invalid_short.jobs),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-errors,default,110,+test=jobs $(TB_STRESS) $(TB_ERRORS),$(TB_CASES)/zero_codewords.jobs $(addprefix $(TB_JOBS)/,random_encode.jobs random_invalid.jobs),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-errors-small,small,116,+test=jobs $(TB_STRESS) $(TB_ERRORS),$(TB_CASES)/zero_codewords.jobs $(addprefix $(TB_JOBS)/,random_decode.jobs random_invalid.jobs),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort,default,111,+test=jobs $(TB_STRESS) +abort=20 +toggle=10 +ring_mode=spread,$(TB_CASES)/zero_codewords.jobs $(TB_JOBS)/random_encode.jobs $(TB_SHORT_MIX),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort-dec,default,117,+test=jobs $(TB_STRESS) +abort=20 +toggle=10 +ring_mode=spread,$(addprefix $(TB_JOBS)/,decode_directed.jobs random_decode.jobs landing_switches.jobs) $(TB_SHORT_MIX),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort-fetch,default,147,+test=abort_fetch $(TB_STRESS) +abort=25 +toggle=15 +err_fetch=10 +ring_mode=spread,$(TB_CASES)/zero_codewords.jobs $(addprefix $(TB_JOBS)/,random_encode.jobs random_decode.jobs) $(TB_SHORT_MIX),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort-fetch-small,small,148,+test=abort_fetch $(TB_STRESS) +abort=25 +toggle=15 +err_fetch=10 +ring_mode=spread,$(TB_CASES)/zero_codewords.jobs $(TB_JOBS)/random_decode.jobs $(TB_SHORT_MIX),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-review,default,113,+test=review +ring_mode=one $(TB_STRESS),$(TB_CASES)/review_cases.jobs,$(TB_MODEL_STAMP)))

# Targets: decode latency and the sustained load of one slot
$(eval $(call top_test,top-latency,default,114,+test=latency +ring_mode=one +short_latency,$(TB_CASES)/zero_latency.jobs $(TB_JOBS)/top_latency.jobs,$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-load,default,115,+test=load +mem_stall=20 +watchdog=1000000,$(TB_JOBS)/top_load.jobs $(TB_JOBS)/search_load.jobs,$(TB_MODEL_STAMP) $(TB_JOBS)/.search_written))

# The gate-level job mix on the RTL, with the seeds of the netlist runs
$(eval $(call top_test,top-gate-mix,default,201,+test=jobs $(TB_STRESS),$(TB_JOBS)/gate_mix.jobs,$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-gate-mix-small,small,202,+test=jobs $(TB_STRESS),$(TB_JOBS)/gate_mix.jobs,$(TB_MODEL_STAMP)))

# Model jobs that combine or segment, on their own so that the mixes above stay clean
$(eval $(call top_test,top-landing,default,129,+test=jobs $(TB_STRESS),$(TB_JOBS)/landing_switches.jobs,$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-landing-small,small,128,+test=jobs $(TB_STRESS),$(TB_JOBS)/landing_switches.jobs,$(TB_MODEL_STAMP)))

# Combining registers and context readback at reset, both builds
$(eval $(call top_test,top-comb-regs,default,132,+test=comb_regs,,))
$(eval $(call top_test,top-comb-regs-small,small,133,+test=comb_regs,,))

# Soft combining over several transmissions, between plain decodes and encodes
$(eval $(call top_test,top-comb,default,130,+test=steps $(TB_STRESS),$(TB_JOBS)/comb_transmissions.jobs,$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-comb-small,small,131,+test=steps $(TB_STRESS),$(TB_JOBS)/comb_transmissions.jobs,$(TB_MODEL_STAMP)))

# Context rules: busy wait, pass frees, fail keeps, mismatch, invalid context, timeout, readback
$(eval $(call top_test,top-comb-rules,default,134,+test=steps $(TB_STRESS),$(TB_JOBS)/comb_rules.jobs,$(TB_MODEL_STAMP)))

# Segmented decodes, and segmented combining on contexts 30 and 31
$(eval $(call top_test,top-seg-comb,default,135,+test=steps $(TB_STRESS),$(TB_JOBS)/seg_decodes.jobs,$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-seg-comb-small,small,136,+test=steps $(TB_STRESS),$(TB_JOBS)/seg_decodes.jobs,$(TB_MODEL_STAMP)))

# Segmented jobs queued behind a job that waits for a busy context
$(eval $(call top_test,top-comb-wait-seg,default,137,+test=steps $(TB_STRESS),$(TB_JOBS)/comb_wait_seg.jobs,$(TB_MODEL_STAMP)))

# Accumulate with N = 1,024 and E = 8,192 beside other readers, memory stalling
$(eval $(call top_test,top-comb-stall,default,138,+test=steps +mem_latency=60 +mem_stall=60 +mem_reorder=1 +ring_log2=2,$(TB_JOBS)/comb_stall.jobs,$(TB_MODEL_STAMP)))

# Read and write errors, aborts and a reset on the stored sums
$(eval $(call top_test,top-comb-faults,default,139,+test=steps $(TB_STRESS),$(TB_JOBS)/comb_faults.jobs,$(TB_MODEL_STAMP)))

# Slot tick past 2^16, with a context aging across the wrap
$(eval $(call top_test,top-comb-tick-wrap,default,140,+test=steps +watchdog=3000000,$(TB_JOBS)/comb_tick_wrap.jobs,$(TB_MODEL_STAMP)))

# Aborts swept over time at fixed memory timing: a segmented decode beside a plain one, and the output writes
TB_SWEEP := $(TB_JOBS)/abort_sweeps.jobs
TB_SWEEP_MEM := +mem_latency=30 +watchdog=60000000 +stall_limit=200000
$(eval $(call top_test,top-abort-seg,default,141,+test=abort_seg $(TB_SWEEP_MEM),$(TB_SWEEP),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort-seg-small,small,142,+test=abort_seg $(TB_SWEEP_MEM),$(TB_SWEEP),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort-sweep-enc,default,143,+test=abort_sweep +sweep=enc $(TB_SWEEP_MEM),$(TB_SWEEP),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort-sweep-dec,default,144,+test=abort_sweep +sweep=dec $(TB_SWEEP_MEM),$(TB_SWEEP),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort-sweep-dec-small,small,145,+test=abort_sweep +sweep=dec $(TB_SWEEP_MEM),$(TB_SWEEP),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort-sweep-spill,default,146,+test=abort_sweep +sweep=spill +sweep_coarse=26 $(TB_SWEEP_MEM),$(TB_SWEEP),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-abort-sweep-decspill,default,149,+test=abort_sweep +sweep=decspill $(TB_SWEEP_MEM),$(TB_SWEEP),$(TB_MODEL_STAMP)))
