# Short-code decoder standalone synthesis at the slow corner

.PHONY: synth-rmd
synth-rmd:
	tools/synth_unit.sh ogc_rmd rtl/rmd/rmd.f syn/rmd/ogc_rmd.sdc $(BUILD)/rmd/syn
