# Line and branch coverage

COV_DIR    := $(BUILD)/coverage
COV_RUNS   := $(COV_DIR)/runs
COV_BUILDS := default small
COV_VFLAGS := --cc --main --exe --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style \
              --timescale 1ns/1ps --output-split 30000 --x-initial unique --x-assign unique -j 2 \
              -CFLAGS -DVL_USER_STOP $(abspath dv/coverage/cov_stop.cpp)

# Compile a verilated testbench: $(1) folder, $(2) prefix of its make file.
# The testbench's own processes come out as one C++ function of tens of
# megabytes, which takes minutes to compile even unoptimized, so a file over
# COV_BIG_FILE is compiled at -O0 and the rest at -O1. At -O1 the runs take
# about a quarter of their time at -O0 and write the same coverage data. The
# big file reads the plain header, because the precompiled one is built at
# -O1 and gcc refuses it at -O0.
COV_BIG_FILE := 8M
cov_compile = big=""; \
  for file in $$(find $(1) -maxdepth 1 -name '*.cpp' -size +$(COV_BIG_FILE)); do \
    name=$$(basename $$file .cpp); \
    awk -v name=$$name '$$1 == name { found = 1 } END { exit !found }' $(1)/$(2)_classes.mk && big="$$big $$name.o"; \
  done; \
  flags=(OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1); \
  if [ -n "$$big" ]; then \
    flags+=("--eval=$$big: override OPT_FAST := -O0" "--eval=$$big: override VK_PCH_I_FAST := -include $(2)__pch.h"); \
    echo "[coverage] compiling$$big at -O0 and the rest at -O1"; \
  fi; \
  $(MAKE) --no-print-directory -C $(1) -f $(2).mk "$${flags[@]}"
COV_PARAMS_default := -GENABLE_ENC=1 -GENABLE_COMB=1 -GMAX_L=8
COV_PARAMS_small   := $(TB_SMALL)
COV_RUN_FILES :=

.PHONY: coverage coverage-build coverage-runs coverage-inputs

# Build the top-level testbench for each shipped build
$(COV_DIR)/%/Vtb_top: dv/coverage/cov_stop.cpp $(TB_CHECKERS) dv/tb/tb_top.sv $(wildcard dv/tb/*.svh) dv/bfm/ogc_axi_mem.sv $(MODELS_V) $(wildcard rtl/*/*.v rtl/*/*.vh rtl/*.vh rtl/*/*.f) $(RTL_F)
	@echo "[coverage] building the $* testbench"
	@mkdir -p $(COV_DIR)
	@rm -f $@
	@echo $$(date +%s) >$(COV_DIR)/build-$*.start
	@verilator $(COV_VFLAGS) $(COV_PARAMS_$*) $(TB_FILES) --top-module tb_top -Mdir $(COV_DIR)/$* \
	  >$(COV_DIR)/build-$*.log 2>&1 || (grep -E '%Error' $(COV_DIR)/build-$*.log | head -20; false)
	+@{ $(call cov_compile,$(COV_DIR)/$*,Vtb_top); } >>$(COV_DIR)/build-$*.log 2>&1 \
	  || (grep -E 'rror' $(COV_DIR)/build-$*.log | head -20; false)
	@echo "[coverage] built the $* testbench ($$(( $$(date +%s) - $$(cat $(COV_DIR)/build-$*.start) )) s)"

# Run one top-level test declared in dv/tb/top.mk with top_test: $(1) name
define cov_test
COV_RUN_FILES += $(COV_RUNS)/$(1).dat
$(COV_RUNS)/$(1).dat: $(TOP_DEPS_$(1)) | $(COV_DIR)/$(TOP_BUILD_$(1))/Vtb_top
	@mkdir -p $(COV_RUNS)
	@rm -f $$@
	@$$(call tb_join,$(COV_RUNS)/$(1).jobs,$(TOP_FILES_$(1)))
	@echo "[coverage] $(1): running on the $(TOP_BUILD_$(1)) build"
	@start=$$$$(date +%s); \
	  $(COV_DIR)/$(TOP_BUILD_$(1))/Vtb_top +verilator+seed+$(TOP_SEED_$(1)) +verilator+rand+reset+2 +verilator+error+limit+100 \
	  +seed=$(TOP_SEED_$(1)) $(TOP_ARGS_$(1)) $(if $(strip $(TOP_FILES_$(1))),+jobs=$(COV_RUNS)/$(1).jobs) \
	  +verilator+coverage+file+$$@ >$(COV_RUNS)/$(1).log 2>&1; echo "exit $$$$?" >>$(COV_RUNS)/$(1).log; \
	  verdict=$$$$(grep -E '^(PASS|FAIL)' $(COV_RUNS)/$(1).log | tail -1); \
	  echo "[coverage] $(1): $$$${verdict:-no verdict} ($$$$(( $$$$(date +%s) - start )) s)"
endef

# Every top-level test but the slot-tick wrap, which spends 3 million cycles on
# ticks, the segmented abort sweeps, whose 13.4 million cycles a build take
# about an hour in the coverage build, and the adaptive abort sweeps, whose
# coarser runs (top-abort-adapt-coarse and the like) stand in for them, and
# the late-abort sweeps of combining accumulates, of 0.8 and 1.9 million cycles
COV_LEFT_OUT := top-comb-tick-wrap top-abort-seg top-abort-seg-small top-abort-adapt top-abort-adapt-small \
                top-abort-adapt-seg top-abort-adapt-seg-small top-abort-adapt-comb \
                top-comb-abort-late top-comb-abort-late-seg
COV_TOP_RUNS := $(filter-out $(COV_LEFT_OUT),$(TOP_RUNS))
$(foreach run,$(COV_TOP_RUNS),$(eval $(call cov_test,$(run))))

# Build the unit testbenches that read their cases from this folder, one parameter set each
COV_UNITS := dma jobq prune dec rmd
COV_UNIT_FILES_dma   := -Irtl -f rtl/common/common.f -f $(DMA_RTL_F) -f dv/unit/dma/dma.f
COV_UNIT_FILES_jobq  := $(JOBQ_SRCS)
# The decoder units also carry the cover points of the path metrics and the verdict
COV_UNIT_COVER       := dv/checkers/ogc_cover_prune.sv dv/checkers/ogc_cover_verdict.sv
COV_UNIT_FILES_prune := $(PRUNE_SIM_FILES) $(COV_UNIT_COVER) -GMAX_L=8
COV_UNIT_FILES_dec   := $(DEC_FILES) $(COV_UNIT_COVER) dv/checkers/ogc_cover_node.sv +define+OGC_TB_SPLIT -GMAX_L=8
COV_UNIT_FILES_rmd   := $(RMD_FILES)

$(COV_DIR)/unit-%/Vtb: dv/coverage/cov_stop.cpp $(wildcard dv/unit/*/*.sv dv/unit/*/*.f) $(TB_CHECKERS) $(wildcard rtl/*/*.v rtl/*/*.vh rtl/*.vh rtl/*/*.f)
	@echo "[coverage] building the $* unit testbench"
	@mkdir -p $(COV_DIR)
	@rm -f $@
	@echo $$(date +%s) >$(COV_DIR)/build-unit-$*.start
	@verilator $(COV_VFLAGS) $(COV_UNIT_FILES_$*) --top-module tb_$* -Mdir $(COV_DIR)/unit-$* -o Vtb \
	  >$(COV_DIR)/build-unit-$*.log 2>&1 || (grep -E '%Error' $(COV_DIR)/build-unit-$*.log | head -20; false)
	+@{ $(call cov_compile,$(COV_DIR)/unit-$*,Vtb_$*); } >>$(COV_DIR)/build-unit-$*.log 2>&1 \
	  || (grep -E 'rror' $(COV_DIR)/build-unit-$*.log | head -20; false)
	@echo "[coverage] built the $* unit testbench ($$(( $$(date +%s) - $$(cat $(COV_DIR)/build-unit-$*.start) )) s)"

# Write the decoder unit cases with the same step as its unit test
$(COV_DIR)/dec-cases8/count.hex: dv/unit/dec/gen_cases.py $(wildcard dv/model/ogcmodel/*.py)
	@echo "[coverage] writing the decoder unit cases"
	@$(PYTHON) dv/unit/dec/gen_cases.py --out $(COV_DIR)/dec-cases8 --max-l 8 >$(COV_DIR)/dec-cases8.log 2>&1 \
	  || (tail -5 $(COV_DIR)/dec-cases8.log; false)

$(COV_DIR)/dec-dl8/count.hex: dv/unit/dec/gen_cases.py $(wildcard dv/model/ogcmodel/*.py)
	@echo "[coverage] writing the decoder search cases"
	@$(PYTHON) dv/unit/dec/gen_cases.py --out $(COV_DIR)/dec-dl8 --max-l 8 --mode dl >$(COV_DIR)/dec-dl8.log 2>&1 \
	  || (tail -5 $(COV_DIR)/dec-dl8.log; false)

# Run one unit test: $(1) test, $(2) unit, $(3) seed, $(4) plusargs, $(5) inputs
define cov_unit_test
COV_RUN_FILES += $(COV_RUNS)/$(1).dat
$(COV_RUNS)/$(1).dat: $(5) | $(COV_DIR)/unit-$(2)/Vtb
	@mkdir -p $(COV_RUNS)
	@rm -f $$@
	@echo "[coverage] $(1): running the $(2) unit testbench"
	@start=$$$$(date +%s); \
	  $(COV_DIR)/unit-$(2)/Vtb +verilator+seed+$(3) +verilator+rand+reset+2 +verilator+error+limit+100 \
	  $(4) +verilator+coverage+file+$$@ >$(COV_RUNS)/$(1).log 2>&1; echo "exit $$$$?" >>$(COV_RUNS)/$(1).log; \
	  verdict=$$$$(grep -E '^(PASS|FAIL)' $(COV_RUNS)/$(1).log | tail -1); \
	  echo "[coverage] $(1): $$$${verdict:-no verdict} ($$$$(( $$$$(date +%s) - start )) s)"
endef

$(foreach test,$(DMA_TESTS),$(eval $(call cov_unit_test,dma-$(subst _,-,$(test)),dma,7,+test=$(test))))
$(eval $(call cov_unit_test,jobq,jobq,1,))
$(eval $(call cov_unit_test,jobq-random-state,jobq,7,))
$(eval $(call cov_unit_test,prune-l8,prune,1,))
$(eval $(call cov_unit_test,dec-l8,dec,1,+dir=$(COV_DIR)/dec-cases8,$(COV_DIR)/dec-cases8/count.hex))
$(eval $(call cov_unit_test,dec-dl-l8,dec,1,+dir=$(COV_DIR)/dec-dl8,$(COV_DIR)/dec-dl8/count.hex))
$(eval $(call cov_unit_test,rmd,rmd,1,+dir=$(RMD_BUILD),$(RMD_CASES)))
$(eval $(call cov_unit_test,rmd-random-state,rmd,7,+dir=$(RMD_BUILD),$(RMD_CASES)))

COV_BINARIES := $(addprefix $(COV_DIR)/,$(addsuffix /Vtb_top,$(COV_BUILDS)) $(addsuffix /Vtb,$(addprefix unit-,$(COV_UNITS))))

coverage-build: $(COV_BINARIES)

# Start the longest runs first, so that none of them starts late and holds up
# the merge. Each run starts as soon as its own testbench is built.
COV_SLOW_RUNS := top-abort-sweep-decleaf top-abort-sweep-decspill top-abort-sweep-dec-small top-dec-mix \
                 top-abort-sweep-enc top-load top-abort-sweep-dec top-abort-adapt-seg-coarse \
                 top-abort-adapt-seg-coarse-small top-abort-sweep-spill top-queue-word top-mix-small \
                 top-errors-small top-enc-mix top-abort-dec
COV_FIRST := $(filter $(COV_RUN_FILES),$(patsubst %,$(COV_RUNS)/%.dat,$(COV_SLOW_RUNS)))
coverage-runs: $(COV_FIRST) $(filter-out $(COV_FIRST),$(COV_RUN_FILES))

# Write the model job files of the top-level runs, which make test reads too
coverage-inputs: $(sort $(foreach run,$(COV_TOP_RUNS),$(TOP_DEPS_$(run))))

# Under make -jN the builds and runs share the caller's N slots, otherwise
# they take one slot a core
cov_jobs = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(NPROC))

# Merge every run and report per RTL file
coverage:
	@rm -rf $(COV_RUNS) $(COV_DIR)/coverage.info
	+@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -k $(cov_jobs) coverage-runs; \
	  echo "[coverage] merging $(words $(COV_RUN_FILES)) runs"; \
	  verilator_coverage --write-info $(COV_DIR)/coverage.info $(COV_RUN_FILES) >$(COV_DIR)/merge.log 2>&1 || cat $(COV_DIR)/merge.log; \
	  printf '%s\n' $(foreach run,$(COV_TOP_RUNS),"$(run) $(TOP_BUILD_$(run))") >$(COV_DIR)/run_builds.txt; \
	  $(PYTHON) dv/coverage/report.py --info $(COV_DIR)/coverage.info --runs $(COV_RUNS) \
	    --exclusions dv/coverage/exclusions.txt --missed $(COV_DIR)/missed.txt --plan doc/testplan.rst \
	    --run-builds $(COV_DIR)/run_builds.txt $(COV_RUN_FILES); rc=$$?; \
	  echo "[coverage] run time $$(( $$(date +%s) - start )) s"; exit $$rc
