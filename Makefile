# Ogeechee-SCL

SHELL      := /bin/bash
BUILD      ?= build
RESULTS    := $(BUILD)/results
NPROC      ?= $(shell nproc)
RTL_F      := rtl/ogc.f
MODELS_V   := dv/models/ogc_macro_models.v
RUN_TEST   := dv/scripts/run_test.sh
PYTHON     ?= python3

include tools/tools.mk
include tools/layout.mk

# Write a unit test's cases once, ahead of every run that reads them:
# $(1) generator script, $(2) output folder
unit_cases = $(2)/.$(basename $(notdir $(1)))
define unit_cases_rule
$(call unit_cases,$(1),$(2)): $(1) $$(wildcard dv/model/ogcmodel/*.py)
	@mkdir -p $(2)
	@$$(PYTHON) $(1) $(2) >$(2)/$(basename $(notdir $(1))).log 2>&1 || (tail -5 $(2)/$(basename $(notdir $(1))).log; false)
	@touch $$@
endef

# Build combinations: the two shipped builds and the six others that the
# parameters allow, as -G lists of ENABLE_ENC, ENABLE_COMB and MAX_L
build_params = -GENABLE_ENC=$(1) -GENABLE_COMB=$(2) -GMAX_L=$(3)
LINT_BUILDS := default small enc1-comb1-l4 enc1-comb0-l8 enc1-comb0-l4 enc0-comb1-l8 enc0-comb1-l4 enc0-comb0-l8
PARAMS_default       := $(call build_params,1,1,8)
PARAMS_small         := $(call build_params,0,0,4)
PARAMS_enc1-comb1-l4 := $(call build_params,1,1,4)
PARAMS_enc1-comb0-l8 := $(call build_params,1,0,8)
PARAMS_enc1-comb0-l4 := $(call build_params,1,0,4)
PARAMS_enc0-comb1-l8 := $(call build_params,0,1,8)
PARAMS_enc0-comb1-l4 := $(call build_params,0,1,4)
PARAMS_enc0-comb0-l8 := $(call build_params,0,0,8)

UNIT_TESTS :=
TOP_TESTS  :=
FORMAL_TARGETS :=

include $(sort $(wildcard dv/unit/*/unit.mk))
include $(sort $(wildcard dv/tb/*.mk))
include syn/synth.mk
include syn/rmd/rmd.mk
include syn/pnr.mk
include dv/mutants/mutants.mk
include dv/coverage/coverage.mk

ALL_TESTS  := $(UNIT_TESTS) $(TOP_TESTS)

.PHONY: all lint test elab formal tests-all clean $(ALL_TESTS) $(addprefix lint-,$(LINT_BUILDS)) $(addprefix elab-,$(LINT_BUILDS))

all: lint test

# Lint every build combination
LINT_WAIVERS := dv/lint/waivers.vlt

lint: $(addprefix lint-,$(LINT_BUILDS))

$(addprefix lint-,$(LINT_BUILDS)): lint-%:
	@echo "[lint] $* build: verilator -Wall"
	verilator --lint-only -Wall $(LINT_WAIVERS) -Irtl $(PARAMS_$*) -f $(RTL_F) $(MODELS_V) --top-module ogc_top
	@echo "[lint] $* build: slang"
	slang -Irtl $(subst -G,-G ,$(PARAMS_$*)) -f $(RTL_F) $(MODELS_V) --top ogc_top

# Self-checking tests
test:
	@rm -rf $(RESULTS)
	@$(MAKE) --no-print-directory -k -j$(NPROC) tests-all; true
	@dv/scripts/summary.sh $(RESULTS) dv/known_failures.txt $(ALL_TESTS)

tests-all: $(ALL_TESTS)

# Synthesis-tool elaboration checks on every build combination
elab: $(addprefix elab-,$(LINT_BUILDS))

$(addprefix elab-,$(LINT_BUILDS)): elab-%:
	@echo "[elab] $* build"
	$(call elab_run,ogc_top,$(PARAMS_$*),$(RTL_F),$(MODELS_V))

# Formal proofs, the longest first. Under make -jN the proofs share the
# caller's N slots, otherwise they take one slot a core.
FORMAL_FIRST := formal-jobq-deep formal-psum-store formal-psum-store-cover formal-jobq-cover formal-prune-node
FORMAL_ORDER  = $(filter $(FORMAL_TARGETS),$(FORMAL_FIRST)) $(filter-out $(FORMAL_FIRST),$(FORMAL_TARGETS))
formal_jobs   = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(NPROC))

formal:
	@rm -rf $(RESULTS)
	+@$(MAKE) --no-print-directory -k $(formal_jobs) $(FORMAL_ORDER); true
	@dv/scripts/summary.sh $(RESULTS) dv/known_failures.txt $(FORMAL_TARGETS)

clean:
	rm -rf $(BUILD)

# Netlist sign-off, outside CI
include syn/signoff.mk
