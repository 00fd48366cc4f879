# Short-code decoder unit tests

RMD_BUILD := build/rmd
RMD_FILES := -Irtl -f rtl/common/common.f -f rtl/rmd/rmd.f $(MODELS_V) \
             dv/checkers/ogc_rmd_chk.sv dv/checkers/ogc_rmd_binds.sv \
             dv/unit/rmd/tb_rmd.sv

UNIT_TESTS += test-rmd test-rmd-random-state

# Write the cases once, because both tests read them
RMD_CASES := $(call unit_cases,dv/unit/rmd/rmd_cases.py,$(RMD_BUILD))
$(eval $(call unit_cases_rule,dv/unit/rmd/rmd_cases.py,$(RMD_BUILD)))

test-rmd: $(RMD_CASES)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(RMD_FILES) +dir=$(RMD_BUILD),tb_rmd,1)

test-rmd-random-state: $(RMD_CASES)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(RMD_FILES) +dir=$(RMD_BUILD) $(call sim_rand_state,7,ogc_rmd),tb_rmd,7)
