# Top-level job mixes of the build combinations that do not ship

TBB_JOBS   := $(TB_DIR)/build_jobs
TBB_BUILDS := enc1-comb1-l4 enc1-comb0-l8 enc1-comb0-l4 enc0-comb1-l8 enc0-comb1-l4 enc0-comb0-l8

$(foreach build,$(TBB_BUILDS),$(eval TB_PARAMS_$(build) := $(PARAMS_$(build))))

# Named seeds
seed_build_enc1-comb1-l4 := 301
seed_build_enc1-comb0-l8 := 302
seed_build_enc1-comb0-l4 := 303
seed_build_enc0-comb1-l8 := 304
seed_build_enc0-comb1-l4 := 305
seed_build_enc0-comb0-l8 := 306

# Model job files, one per combination
TBB_MODEL_STAMP := $(TBB_JOBS)/.written
$(TBB_MODEL_STAMP): dv/model/gen_jobs.py dv/model/gen_search_jobs.py $(wildcard dv/model/ogcmodel/*.py) $(TB_CASES)/build_mix.cases
	@echo "[tb] writing the job mixes of the build combinations with the reference model"
	@mkdir -p $(TBB_JOBS)
	@$(PYTHON) dv/model/gen_jobs.py $(TBB_JOBS) --build-mix $(TBB_BUILDS) >$(TB_DIR)/gen_build_jobs.log 2>&1 \
	  || (tail -5 $(TB_DIR)/gen_build_jobs.log; false)
	@touch $@

# Declare the mix of one combination: $(1) build. These tests stay out of
# make coverage, which builds its testbench for the two shipped builds only.
define build_mix_test
TOP_TESTS += test-top-build-$(1)
test-top-build-$(1): $(TBB_MODEL_STAMP)
	@$$(RUN_TEST) $$@ $$(RESULTS) -- $$(call tb_sim,$(seed_build_$(1)),$$(TB_PARAMS_$(1)) +test=jobs $$(TB_STRESS) +jobs=$(TBB_JOBS)/build_mix_$(1).jobs)
endef

$(foreach build,$(TBB_BUILDS),$(eval $(call build_mix_test,$(build))))
