# Top-level synthesis of both builds

SYNTH_DIR  := $(BUILD)/synth
SYNTH_SDC  := syn/ogc_top.sdc
SYNTH_KEEP := ogc_regs ogc_jobq ogc_dma ogc_seq ogc_rrec_join ogc_rrec ogc_froz \
              ogc_dec ogc_dec_sched ogc_llr ogc_prune ogc_psum
SYNTH_KEEP_default := $(SYNTH_KEEP) ogc_enc ogc_comb
SYNTH_KEEP_small   := $(SYNTH_KEEP)

.PHONY: synth synth-default synth-small

# Run both builds, then report each
synth: synth-default synth-small

synth-default synth-small: synth-%:
	tools/synth_top.sh $(SYNTH_SDC) $(SYNTH_DIR)/$* "$(SYNTH_KEEP_$*)" $(subst -G,,$(PARAMS_$*))
	$(PYTHON) tools/synth_report.py $(SYNTH_DIR)/$* $*
