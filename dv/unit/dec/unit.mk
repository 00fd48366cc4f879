# Decoder core unit tests

DEC_BUILD := $(BUILD)/dec
DEC_FILES := -Irtl -f rtl/common/common.f -f rtl/dec/dec.f $(MODELS_V) \
	dv/checkers/ogc_prune_chk.sv dv/checkers/ogc_prune_binds.sv \
	dv/checkers/ogc_dec_chk.sv dv/checkers/ogc_llr_chk.sv dv/checkers/ogc_psum_chk.sv \
	dv/checkers/ogc_dec_ptr_chk.sv dv/checkers/ogc_psum_store_chk.sv \
	dv/checkers/ogc_dec_binds.sv dv/unit/dec/tb_dec.sv

UNIT_TESTS += test-dec-fg test-dec-l8 test-dec-l4 test-dec-nodes-l8 test-dec-nodes-l4

test-dec-fg:
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,-Irtl rtl/dec/ogc_llr_fg.v dv/unit/dec/tb_llr_fg.sv,tb_llr_fg,1)

test-dec-l8:
	@$(RUN_TEST) $@ $(RESULTS) -- bash -c '$(PYTHON) dv/unit/dec/gen_cases.py --out $(DEC_BUILD)/cases8 --max-l 8 --mode leaf && $(call sim_run,$(DEC_FILES) -GMAX_L=8 +dir=$(DEC_BUILD)/cases8,tb_dec,1)'

test-dec-l4:
	@$(RUN_TEST) $@ $(RESULTS) -- bash -c '$(PYTHON) dv/unit/dec/gen_cases.py --out $(DEC_BUILD)/cases4 --max-l 4 --mode leaf && $(call sim_run,$(DEC_FILES) -GMAX_L=4 +dir=$(DEC_BUILD)/cases4,tb_dec,1)'

# Every case of the two above without LEAF, and the node cases
test-dec-nodes-l8:
	@$(RUN_TEST) $@ $(RESULTS) -- bash -c '$(PYTHON) dv/unit/dec/gen_cases.py --out $(DEC_BUILD)/nodes8 --max-l 8 --mode nodes && $(call sim_run,$(DEC_FILES) -GMAX_L=8 +dir=$(DEC_BUILD)/nodes8,tb_dec,1)'

test-dec-nodes-l4:
	@$(RUN_TEST) $@ $(RESULTS) -- bash -c '$(PYTHON) dv/unit/dec/gen_cases.py --out $(DEC_BUILD)/nodes4 --max-l 4 --mode nodes && $(call sim_run,$(DEC_FILES) -GMAX_L=4 +dir=$(DEC_BUILD)/nodes4,tb_dec,1)'

# Pointer-table and partial-sum store proofs at MAX_L = 4
FORMAL_TARGETS += formal-ptr-llr formal-ptr-psum formal-ptr-llr-node formal-psum-store \
                  formal-psum-store-cover

.PHONY: formal-ptr-llr formal-ptr-psum formal-ptr-llr-node formal-psum-store formal-psum-store-cover
formal-ptr-llr formal-ptr-psum: formal-ptr-%:
	@$(RUN_TEST) $@ $(RESULTS) -- dv/formal/ptr/run.sh $* $(BUILD)/dec/formal_$*

formal-ptr-llr-node:
	@$(RUN_TEST) $@ $(RESULTS) -- dv/formal/ptr/run.sh walk $(BUILD)/dec/formal_walk

formal-psum-store:
	@$(RUN_TEST) $@ $(RESULTS) -- dv/formal/ptr/run.sh store $(BUILD)/dec/formal_store

formal-psum-store-cover:
	@$(RUN_TEST) $@ $(RESULTS) -- dv/formal/ptr/run.sh store-cover $(BUILD)/dec/formal_store_cover
