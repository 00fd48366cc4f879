# Rate-recovery unit tests

RREC_BUILD := build/rrec
RREC_FILES := -Irtl -f rtl/common/common.f -f rtl/rrec/rrec.f $(MODELS_V) \
              dv/checkers/ogc_rrec_chk.sv dv/checkers/ogc_rrec_stage_chk.sv \
              dv/checkers/ogc_rrec_gather_chk.sv \
              dv/checkers/ogc_rrec_binds.sv dv/unit/rrec/tb_rrec.sv

UNIT_TESTS += test-rrec test-rrec-staging-map

# Write the cases once, because two tests read them
RREC_CASES := $(call unit_cases,dv/unit/rrec/rrec_cases.py,$(RREC_BUILD))
$(eval $(call unit_cases_rule,dv/unit/rrec/rrec_cases.py,$(RREC_BUILD)))

test-rrec: $(RREC_CASES)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(RREC_FILES),tb_rrec,1)

test-rrec-staging-map:
	@$(RUN_TEST) $@ $(RESULTS) -- $(PYTHON) dv/model/staging_map.py

UNIT_TESTS += test-rrec-random-state

test-rrec-random-state: $(RREC_CASES)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(RREC_FILES) $(call sim_rand_state,7,ogc_rrec),tb_rrec,7)
