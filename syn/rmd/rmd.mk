# Short-code decoder on its own: lint and synthesis at the slow corner

RMD_F := rtl/rmd/rmd.f

.PHONY: lint-rmd synth-rmd
lint-rmd:
	@echo "[lint] ogc_rmd: verilator -Wall"
	verilator --lint-only -Wall $(LINT_WAIVERS) -Irtl -f $(RMD_F) --top-module ogc_rmd
	@echo "[lint] ogc_rmd: slang"
	slang -Irtl -f $(RMD_F) --top ogc_rmd

synth-rmd:
	tools/synth_unit.sh ogc_rmd $(RMD_F) syn/rmd/ogc_rmd.sdc $(BUILD)/rmd/syn
