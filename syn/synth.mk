# Top-level synthesis of both builds

SYNTH_DIR  := $(BUILD)/synth
SYNTH_SDC  := syn/ogc_top.sdc

# Keep every unit and sub-unit, but flatten the shared library cells and the
# small replicated datapath slices, whose boundaries would cost area
SYNTH_FLAT    := ogc_llr_fg ogc_prune_layer ogc_psum_level ogc_uci_code ogc_dma_rd_client ogc_dma_wr_client
synth_modules  = $(filter-out $(SYNTH_FLAT),$(shell sed -n 's/^module \(ogc_[a-z0-9_]*\).*/\1/p' $(1)))
SYNTH_UNITS   := $(filter-out rtl/common/% rtl/top/ogc_top.v,$(wildcard rtl/*/*.v))
SYNTH_KEEP_default ?= $(call synth_modules,$(SYNTH_UNITS))
# Modules that serve only the downlink search, absent where ENABLE_ENC is 0
SYNTH_SEARCH_ONLY  := rtl/jobq/ogc_jobq_search.v rtl/dec/ogc_dl_walk.v rtl/dec/ogc_dl_syn.v
SYNTH_KEEP_small   ?= $(call synth_modules,$(filter-out rtl/enc/% rtl/comb/% $(SYNTH_SEARCH_ONLY),$(SYNTH_UNITS)))

.PHONY: synth synth-default synth-small

# Run both builds, then report each
synth: synth-default synth-small

# The netlist that layout takes is optimized over the unit borders. A second
# synthesis keeps the units apart and counts their cells against the budget.
synth-default synth-small: synth-%:
	tools/synth_top.sh $(SYNTH_SDC) $(SYNTH_DIR)/$*/units "$(SYNTH_KEEP_$*)" $(subst -G,,$(PARAMS_$*))
	tools/synth_top.sh $(SYNTH_SDC) $(SYNTH_DIR)/$* across $(subst -G,,$(PARAMS_$*))
	$(PYTHON) tools/synth_report.py --units $(SYNTH_DIR)/$*/units $(SYNTH_DIR)/$* $*

# Synthesize a build whose netlist is missing, for the steps that read it
$(SYNTH_DIR)/%/ogc_top.v:
	@$(MAKE) --no-print-directory synth-$*
