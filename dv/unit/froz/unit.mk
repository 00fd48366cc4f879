# Code-construction unit tests

FROZ_BUILD := build/frozenc
FROZ_FILES := -Irtl -f rtl/common/common.f -f rtl/froz/froz.f dv/checkers/ogc_froz_chk.sv dv/checkers/ogc_frozenc_binds.sv

UNIT_TESTS += test-froz-tables test-froz test-froz-rand

test-froz-tables:
	@$(RUN_TEST) $@ $(RESULTS) -- bash -c '$(PYTHON) dv/unit/froz/table_refs.py $(FROZ_BUILD) && $(call sim_run,-Irtl rtl/froz/ogc_froz_rel_rom.v dv/unit/froz/tb_froz_tables.sv,tb_froz_tables,1)'

# Write the cases once, because two tests read them
FROZ_CASES := $(FROZ_BUILD)/.froz_cases
$(FROZ_CASES): dv/unit/froz/froz_cases.py $(wildcard dv/model/ogcmodel/*.py)
	@mkdir -p $(FROZ_BUILD)
	@$(PYTHON) dv/unit/froz/froz_cases.py $(FROZ_BUILD) >$(FROZ_BUILD)/froz_cases.log 2>&1 || (tail -5 $(FROZ_BUILD)/froz_cases.log; false)
	@touch $@

test-froz: $(FROZ_CASES)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(FROZ_FILES) dv/unit/froz/tb_froz.sv,tb_froz,1)

# Same cases from a random start state and another seed
test-froz-rand: $(FROZ_CASES)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(FROZ_FILES) dv/unit/froz/tb_froz.sv $(call sim_rand_state,7,ogc_froz),tb_froz,7)
