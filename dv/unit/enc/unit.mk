# Encoder unit tests

ENC_BUILD := build/frozenc
ENC_FILES := -Irtl -f rtl/common/common.f -f rtl/froz/froz.f -f rtl/enc/enc.f $(MODELS_V) \
             dv/checkers/ogc_froz_chk.sv dv/checkers/ogc_enc_chk.sv \
             dv/checkers/ogc_frozenc_binds.sv dv/unit/enc/enc_dma_model.sv

UNIT_TESTS += test-enc test-enc-rand test-enc-backpressure

# Write the cases once, because three tests read them
ENC_CASES := $(call unit_cases,dv/unit/enc/enc_cases.py,$(ENC_BUILD))
$(eval $(call unit_cases_rule,dv/unit/enc/enc_cases.py,$(ENC_BUILD)))

test-enc: $(ENC_CASES)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(ENC_FILES) dv/unit/enc/tb_enc.sv,tb_enc,1)

# Same jobs from a random start state, with other stalls and latencies
test-enc-rand: $(ENC_CASES)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(ENC_FILES) dv/unit/enc/tb_enc.sv $(call sim_rand_state,11,ogc_enc),tb_enc,3)

# Same jobs with write data held off for 40 cycles at a time, so the pack buffer fills
test-enc-backpressure: $(ENC_CASES)
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(ENC_FILES) dv/unit/enc/tb_enc.sv +write_hold=40,tb_enc,5)
