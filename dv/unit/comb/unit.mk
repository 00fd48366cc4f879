# Combining store unit tests

COMB_FILES := -Irtl -f rtl/common/common.f -f rtl/comb/comb.f $(MODELS_V) \
              dv/checkers/ogc_fifo_chk.sv dv/checkers/ogc_common_binds.sv \
              dv/checkers/ogc_comb_chk.sv dv/unit/comb/comb_dma_model.sv

UNIT_TESTS += test-comb test-comb-rand

test-comb:
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(COMB_FILES) dv/unit/comb/tb_comb.sv +seed=1,tb_comb,1)

# Same sequence from a random start state, with another seed for data and stalls
test-comb-rand:
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(COMB_FILES) dv/unit/comb/tb_comb.sv +seed=7 $(call sim_rand_state,7,ogc_comb),tb_comb,7)

FORMAL_TARGETS += formal-comb-owner

.PHONY: formal-comb-owner
formal-comb-owner:
	@$(RUN_TEST) $@ $(RESULTS) -- dv/formal/comb/run.sh $(BUILD)/comb/formal
