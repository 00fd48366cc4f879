# Decoder core unit tests

DEC_BUILD := $(BUILD)/dec
DEC_FILES := -Irtl -f rtl/common/common.f -f rtl/dec/dec.f $(MODELS_V) \
	dv/checkers/ogc_prune_chk.sv dv/checkers/ogc_prune_binds.sv \
	dv/checkers/ogc_dec_chk.sv dv/checkers/ogc_llr_chk.sv dv/checkers/ogc_psum_chk.sv \
	dv/checkers/ogc_dec_ptr_chk.sv dv/checkers/ogc_psum_store_chk.sv \
	dv/checkers/ogc_dl_chk.sv dv/checkers/ogc_dl_walk_chk.sv \
	dv/checkers/ogc_dec_binds.sv dv/unit/dec/tb_dec.sv

UNIT_TESTS += test-dec-fg test-dec-l8 test-dec-l4 test-dec-nodes-l8 test-dec-nodes-l4 test-dec-split-l8 test-dec-split-l4 \
              test-dec-dl-l8 test-dec-dl-l4

# Compare rate-1 and SPC steps through their signals once the decoder has them
DEC_SPLIT_SIGNALS ?= $(if $(shell grep -l ogc_dec_split rtl/dec/dec.f 2>/dev/null),1,0)
DEC_TB_DEFINES := $(if $(filter 1,$(DEC_SPLIT_SIGNALS)),$(call sim_define,OGC_TB_SPLIT))

test-dec-fg:
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,-Irtl rtl/dec/ogc_llr_fg.v dv/unit/dec/tb_llr_fg.sv,tb_llr_fg,1)

# The uplink tests at MAX_L = 4 leave the search out, as the small build does
test-dec-l8:
	@$(RUN_TEST) $@ $(RESULTS) -- bash -c '$(PYTHON) dv/unit/dec/gen_cases.py --out $(DEC_BUILD)/cases8 --max-l 8 --mode leaf && $(call sim_run,$(DEC_FILES) $(DEC_TB_DEFINES) -GMAX_L=8 +dir=$(DEC_BUILD)/cases8,tb_dec,1)'

test-dec-l4:
	@$(RUN_TEST) $@ $(RESULTS) -- bash -c '$(PYTHON) dv/unit/dec/gen_cases.py --out $(DEC_BUILD)/cases4 --max-l 4 --mode leaf && $(call sim_run,$(DEC_FILES) $(DEC_TB_DEFINES) -GMAX_L=4 -GENABLE_SRCH=0 +dir=$(DEC_BUILD)/cases4,tb_dec,1)'

# Rate-0 and repetition nodes, on codes without rate-1 or SPC nodes
test-dec-nodes-l8:
	@$(RUN_TEST) $@ $(RESULTS) -- bash -c '$(PYTHON) dv/unit/dec/gen_cases.py --out $(DEC_BUILD)/nodes8 --max-l 8 --mode nodes && $(call sim_run,$(DEC_FILES) $(DEC_TB_DEFINES) -GMAX_L=8 +dir=$(DEC_BUILD)/nodes8,tb_dec,1)'

test-dec-nodes-l4:
	@$(RUN_TEST) $@ $(RESULTS) -- bash -c '$(PYTHON) dv/unit/dec/gen_cases.py --out $(DEC_BUILD)/nodes4 --max-l 4 --mode nodes && $(call sim_run,$(DEC_FILES) $(DEC_TB_DEFINES) -GMAX_L=4 -GENABLE_SRCH=0 +dir=$(DEC_BUILD)/nodes4,tb_dec,1)'

# Every case of the LEAF targets without LEAF, and the rate-1 and SPC cases
test-dec-split-l8:
	@$(RUN_TEST) $@ $(RESULTS) -- bash -c '$(PYTHON) dv/unit/dec/gen_cases.py --out $(DEC_BUILD)/split8 --max-l 8 --mode split && $(call sim_run,$(DEC_FILES) $(DEC_TB_DEFINES) -GMAX_L=8 +dir=$(DEC_BUILD)/split8,tb_dec,1)'

test-dec-split-l4:
	@$(RUN_TEST) $@ $(RESULTS) -- bash -c '$(PYTHON) dv/unit/dec/gen_cases.py --out $(DEC_BUILD)/split4 --max-l 4 --mode split && $(call sim_run,$(DEC_FILES) $(DEC_TB_DEFINES) -GMAX_L=4 -GENABLE_SRCH=0 +dir=$(DEC_BUILD)/split4,tb_dec,1)'

# Search entries in downlink mode, LEAF and nodes, syndromes and masks after every step,
# with the node and verdict cover points bound as in the top-level testbench
DEC_DL_FILES := $(DEC_FILES) dv/checkers/ogc_cover_node.sv dv/checkers/ogc_cover_verdict.sv

test-dec-dl-l8:
	@$(RUN_TEST) $@ $(RESULTS) -- bash -c '$(PYTHON) dv/unit/dec/gen_cases.py --out $(DEC_BUILD)/dl8 --max-l 8 --mode dl && $(call sim_run,$(DEC_DL_FILES) $(DEC_TB_DEFINES) -GMAX_L=8 +dir=$(DEC_BUILD)/dl8,tb_dec,1)'

test-dec-dl-l4:
	@$(RUN_TEST) $@ $(RESULTS) -- bash -c '$(PYTHON) dv/unit/dec/gen_cases.py --out $(DEC_BUILD)/dl4 --max-l 4 --mode dl && $(call sim_run,$(DEC_DL_FILES) $(DEC_TB_DEFINES) -GMAX_L=4 +dir=$(DEC_BUILD)/dl4,tb_dec,1)'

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
