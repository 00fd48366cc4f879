# Line and branch coverage

COV_DIR    := $(BUILD)/coverage
COV_JOBS   := $(COV_DIR)/jobs
COV_RUNS   := $(COV_DIR)/runs
COV_BUILDS := default small
COV_VFLAGS := --binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style \
              --timescale 1ns/1ps --output-split 30000 --x-initial unique --x-assign unique -j 4 \
              -CFLAGS -DVL_USER_STOP $(abspath dv/coverage/cov_stop.cpp)
COV_PARAMS_default := -GENABLE_ENC=1 -GENABLE_COMB=1 -GMAX_L=8
COV_PARAMS_small   := $(TB_SMALL)
COV_RUN_FILES :=

.PHONY: coverage coverage-build coverage-runs

# Build the top-level testbench for each shipped build
$(COV_DIR)/%/Vtb_top: dv/coverage/cov_stop.cpp $(TB_CHECKERS) dv/tb/tb_top.sv dv/bfm/ogc_axi_mem.sv $(MODELS_V) $(wildcard rtl/*/*.v rtl/*/*.vh rtl/*.vh rtl/*/*.f) $(RTL_F)
	@echo "[coverage] building the $* testbench"
	@mkdir -p $(COV_DIR)
	@verilator $(COV_VFLAGS) $(COV_PARAMS_$*) $(TB_FILES) --top-module tb_top -Mdir $(COV_DIR)/$* \
	  >$(COV_DIR)/build-$*.log 2>&1 || (grep -E '%Error' $(COV_DIR)/build-$*.log | head -20; false)

# Write the model job files with the same step as the top-level tests
$(COV_JOBS)/.written: dv/model/gen_jobs.py $(wildcard dv/model/ogcmodel/*.py) $(wildcard $(TB_CASES)/*.txt)
	@echo "[coverage] writing job files with the reference model"
	@mkdir -p $(COV_JOBS)
	@$(PYTHON) dv/model/gen_jobs.py $(COV_JOBS) >$(COV_DIR)/gen_jobs.log 2>&1 || (tail -5 $(COV_DIR)/gen_jobs.log; false)
	@touch $@

# Run one top-level test: $(1) test, $(2) build, $(3) seed, $(4) plusargs, $(5) job files
define cov_test
COV_RUN_FILES += $(COV_RUNS)/$(1).dat
$(COV_RUNS)/$(1).dat: $(COV_JOBS)/.written | $(COV_DIR)/$(2)/Vtb_top
	@mkdir -p $(COV_RUNS)
	@rm -f $$@
	@cat $(5) >$(COV_RUNS)/$(1).jobs
	@echo "[coverage] $(1): running on the $(2) build"
	@$(COV_DIR)/$(2)/Vtb_top +verilator+seed+$(3) +verilator+rand+reset+2 +verilator+error+limit+100 \
	  +seed=$(3) $(4) +jobs=$(COV_RUNS)/$(1).jobs +verilator+coverage+file+$$@ >$(COV_RUNS)/$(1).log 2>&1; \
	  echo "exit $$$$?" >>$(COV_RUNS)/$(1).log
	@verdict=$$$$(grep -E '^(PASS|FAIL)' $(COV_RUNS)/$(1).log | tail -1); echo "[coverage] $(1): $$$${verdict:-no verdict}"
endef

COV_CASES_ZERO := $(TB_CASES)/invalid_descriptors.jobs $(TB_CASES)/zero_codewords.jobs
COV_CASES_RESET := $(TB_CASES)/invalid_descriptors.jobs $(TB_CASES)/zero_codewords.jobs
COV_ERRORS := +err_read=15 +err_write=15 +err_fetch=5 +ring_mode=spread

$(eval $(call cov_test,top-regs,default,101,+test=regs,$(TB_CASES)/invalid_descriptors.jobs))
$(eval $(call cov_test,top-regs-small,small,102,+test=regs,$(TB_CASES)/invalid_descriptors.jobs))
$(eval $(call cov_test,top-zero,default,103,+test=jobs $(TB_STRESS),$(COV_CASES_ZERO)))
$(eval $(call cov_test,top-zero-small,small,104,+test=jobs $(TB_STRESS),$(COV_CASES_ZERO)))
$(eval $(call cov_test,top-reset,default,105,+test=reset $(TB_STRESS),$(COV_CASES_RESET)))
$(eval $(call cov_test,top-reset-small,small,106,+test=reset $(TB_STRESS),$(COV_CASES_RESET)))
$(eval $(call cov_test,top-dec-mix,default,107,+test=jobs $(TB_STRESS),$(addprefix $(COV_JOBS)/,decode_directed.jobs random_decode.jobs landing_switches.jobs)))
$(eval $(call cov_test,top-enc-mix,default,108,+test=jobs $(TB_STRESS) +ring_mode=spread,$(addprefix $(COV_JOBS)/,encode_directed.jobs random_encode.jobs invalid_directed.jobs random_invalid.jobs)))
$(eval $(call cov_test,top-mix-small,small,109,+test=jobs $(TB_STRESS),$(addprefix $(COV_JOBS)/,decode_directed.jobs encode_directed.jobs invalid_directed.jobs random_decode.jobs)))
$(eval $(call cov_test,top-errors,default,110,+test=jobs $(TB_STRESS) $(COV_ERRORS),$(TB_CASES)/zero_codewords.jobs $(addprefix $(COV_JOBS)/,random_encode.jobs random_invalid.jobs)))
$(eval $(call cov_test,top-abort,default,111,+test=jobs $(TB_STRESS) +abort=20 +toggle=10 +ring_mode=spread,$(TB_CASES)/zero_codewords.jobs $(COV_JOBS)/random_encode.jobs))
$(eval $(call cov_test,top-fatal,default,112,+test=fatal $(TB_STRESS),$(COV_CASES_RESET)))
$(eval $(call cov_test,top-review,default,113,+test=review +ring_mode=one $(TB_STRESS),$(TB_CASES)/review_cases.jobs $(COV_JOBS)/landing_switches.jobs))
$(eval $(call cov_test,top-latency,default,114,+test=latency +ring_mode=one,$(TB_CASES)/zero_latency.jobs $(COV_JOBS)/top_latency.jobs))
$(eval $(call cov_test,top-errors-small,small,116,+test=jobs $(TB_STRESS) $(COV_ERRORS),$(TB_CASES)/zero_codewords.jobs $(addprefix $(COV_JOBS)/,random_decode.jobs random_invalid.jobs)))
$(eval $(call cov_test,top-load,default,115,+test=load +mem_stall=20 +watchdog=1000000,$(COV_JOBS)/top_load.jobs))

# Build the unit testbenches that read their cases from this folder, one parameter set each
COV_UNITS := dma jobq prune dec
COV_UNIT_FILES_dma   := -Irtl -f rtl/common/common.f -f $(DMA_RTL_F) -f dv/unit/dma/dma.f
COV_UNIT_FILES_jobq  := $(JOBQ_SRCS)
COV_UNIT_FILES_prune := $(PRUNE_SIM_FILES) -GMAX_L=8
COV_UNIT_FILES_dec   := $(DEC_FILES) -GMAX_L=8

$(COV_DIR)/unit-%/Vtb: dv/coverage/cov_stop.cpp $(wildcard dv/unit/*/*.sv dv/unit/*/*.f) $(TB_CHECKERS) $(wildcard rtl/*/*.v rtl/*/*.vh rtl/*.vh rtl/*/*.f)
	@echo "[coverage] building the $* unit testbench"
	@mkdir -p $(COV_DIR)
	@verilator $(COV_VFLAGS) $(COV_UNIT_FILES_$*) --top-module tb_$* -Mdir $(COV_DIR)/unit-$* -o Vtb \
	  >$(COV_DIR)/build-unit-$*.log 2>&1 || (grep -E '%Error' $(COV_DIR)/build-unit-$*.log | head -20; false)

# Write the decoder unit cases with the same step as its unit test
$(COV_DIR)/dec-cases8/count.hex: dv/unit/dec/gen_cases.py $(wildcard dv/model/ogcmodel/*.py)
	@echo "[coverage] writing the decoder unit cases"
	@$(PYTHON) dv/unit/dec/gen_cases.py --out $(COV_DIR)/dec-cases8 --max-l 8 >$(COV_DIR)/dec-cases8.log 2>&1 \
	  || (tail -5 $(COV_DIR)/dec-cases8.log; false)

# Run one unit test: $(1) test, $(2) unit, $(3) seed, $(4) plusargs, $(5) inputs
define cov_unit_test
COV_RUN_FILES += $(COV_RUNS)/$(1).dat
$(COV_RUNS)/$(1).dat: $(5) | $(COV_DIR)/unit-$(2)/Vtb
	@mkdir -p $(COV_RUNS)
	@rm -f $$@
	@echo "[coverage] $(1): running the $(2) unit testbench"
	@$(COV_DIR)/unit-$(2)/Vtb +verilator+seed+$(3) +verilator+rand+reset+2 +verilator+error+limit+100 \
	  $(4) +verilator+coverage+file+$$@ >$(COV_RUNS)/$(1).log 2>&1; echo "exit $$$$?" >>$(COV_RUNS)/$(1).log
	@verdict=$$$$(grep -E '^(PASS|FAIL)' $(COV_RUNS)/$(1).log | tail -1); echo "[coverage] $(1): $$$${verdict:-no verdict}"
endef

$(foreach test,$(DMA_TESTS),$(eval $(call cov_unit_test,dma-$(subst _,-,$(test)),dma,7,+test=$(test))))
$(eval $(call cov_unit_test,jobq,jobq,1,))
$(eval $(call cov_unit_test,jobq-random-state,jobq,7,))
$(eval $(call cov_unit_test,prune-l8,prune,1,))
$(eval $(call cov_unit_test,dec-l8,dec,1,+dir=$(COV_DIR)/dec-cases8,$(COV_DIR)/dec-cases8/count.hex))

COV_BINARIES := $(addprefix $(COV_DIR)/,$(addsuffix /Vtb_top,$(COV_BUILDS)) $(addsuffix /Vtb,$(addprefix unit-,$(COV_UNITS))))

coverage-build: $(COV_BINARIES)

coverage-runs: $(COV_RUN_FILES)

# Merge every run and report per RTL file
coverage:
	@rm -rf $(COV_RUNS) $(COV_DIR)/coverage.info
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory coverage-build && \
	  $(MAKE) --no-print-directory -k -j4 $(addprefix -o ,$(COV_BINARIES)) coverage-runs; \
	  echo "[coverage] merging $(words $(COV_RUN_FILES)) runs"; \
	  verilator_coverage --write-info $(COV_DIR)/coverage.info $(COV_RUN_FILES) >$(COV_DIR)/merge.log 2>&1 || cat $(COV_DIR)/merge.log; \
	  $(PYTHON) dv/coverage/report.py --info $(COV_DIR)/coverage.info --runs $(COV_RUNS) \
	    --exclusions dv/coverage/exclusions.txt --missed $(COV_DIR)/missed.txt $(COV_RUN_FILES); rc=$$?; \
	  echo "[coverage] run time $$(( $$(date +%s) - start )) s"; exit $$rc
