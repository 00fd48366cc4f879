# Prune unit tests and proof

PRUNE_SIM_FILES := -Irtl -f rtl/dec/prune.f dv/checkers/ogc_prune_chk.sv \
                   dv/checkers/ogc_prune_binds.sv dv/unit/prune/tb_prune.sv

UNIT_TESTS += test-prune-l4 test-prune-l8

test-prune-l4:
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(PRUNE_SIM_FILES) -GMAX_L=4,tb_prune,1)

test-prune-l8:
	@$(RUN_TEST) $@ $(RESULTS) -- $(call sim_run,$(PRUNE_SIM_FILES) -GMAX_L=8,tb_prune,1)

FORMAL_TARGETS += formal-prune formal-prune-node

.PHONY: formal-prune formal-prune-node
formal-prune:
	@$(RUN_TEST) $@ $(RESULTS) -- dv/formal/prune/run.sh $(BUILD)/prune/formal

formal-prune-node:
	@$(RUN_TEST) $@ $(RESULTS) -- dv/formal/prune/run_node.sh $(BUILD)/prune/formal_node

# Standalone synthesis at the slow corner
.PHONY: synth-prune synth-prune-l4
synth-prune:
	tools/synth_unit.sh ogc_prune rtl/dec/prune.f syn/prune/ogc_prune.sdc $(BUILD)/prune/syn MAX_L=8

synth-prune-l4:
	tools/synth_unit.sh ogc_prune rtl/dec/prune.f syn/prune/ogc_prune.sdc $(BUILD)/prune/syn_l4 MAX_L=4
