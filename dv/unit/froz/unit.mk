# Code-construction unit tests

FROZ_BUILD := build/frozenc
FROZ_FILES := -Irtl -f rtl/common/common.f -f rtl/froz/froz.f dv/checkers/ogc_froz_chk.sv dv/checkers/ogc_frozenc_binds.sv

UNIT_TESTS += test-froz-tables test-froz test-froz-rand test-froz-uplink

test-froz-tables:
	@$(RUN_TEST) $@ $(RESULTS) -- bash -c '$(PYTHON) dv/unit/froz/table_refs.py $(FROZ_BUILD) && $(call sim_run,-Irtl rtl/froz/ogc_froz_rel_rom.v dv/unit/froz/tb_froz_tables.sv,tb_froz_tables,1)'

# Write the cases once, because two tests read them
FROZ_CASES := $(call unit_cases,dv/unit/froz/froz_cases.py,$(FROZ_BUILD))
$(eval $(call unit_cases_rule,dv/unit/froz/froz_cases.py,$(FROZ_BUILD)))

test-froz: $(FROZ_CASES)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(FROZ_FILES) dv/unit/froz/tb_froz.sv,tb_froz,1)

# Same cases from a random start state and another seed
test-froz-rand: $(FROZ_CASES)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(FROZ_FILES) dv/unit/froz/tb_froz.sv $(call sim_rand_state,7,ogc_froz),tb_froz,7)

# Build without the encoder: every request on port 0 builds a decode, and port 1 is never served
test-froz-uplink: $(FROZ_CASES)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(FROZ_FILES) dv/unit/froz/tb_froz.sv -GENABLE_ENC=0 +cases=$(FROZ_BUILD)/froz_cases_uplink.hex,tb_froz,3)
