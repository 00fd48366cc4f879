# Top-level tests of simplified-node decoding and of LEAF

# Named seeds
seed_node_pc := 501
seed_node_pc_small := 502
seed_node_levels := 503
seed_node_levels_small := 504
seed_latency_nodes := 505
seed_reset_leaf := 506
seed_abort_sweep_decleaf := 507

TBN_PC := $(TB_JOBS)/node_codes.jobs
TBN_LEVELS := $(TB_JOBS)/node_levels.jobs

# Parity-check codes with and without LEAF at L = 1, 2, 4 and 8 (INVALID at L = 8 on the small build)
$(eval $(call top_test,top-node-pc,default,$(seed_node_pc),+test=jobs $(TB_STRESS),$(TBN_PC),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-node-pc-small,small,$(seed_node_pc_small),+test=jobs $(TB_STRESS),$(TBN_PC),$(TB_MODEL_STAMP)))

# Nodes at levels 1 to 8 at every list size, with tied and saturating penalties
$(eval $(call top_test,top-node-levels,default,$(seed_node_levels),+test=jobs $(TB_STRESS),$(TBN_LEVELS),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-node-levels-small,small,$(seed_node_levels_small),+test=jobs $(TB_STRESS),$(TBN_LEVELS),$(TB_MODEL_STAMP)))

# The latency code at L = 8 without LEAF against 2,300 cycles
$(eval $(call top_test,top-latency-nodes,default,$(seed_latency_nodes),+test=latency +ring_mode=one,$(TB_JOBS)/top_latency_nodes.jobs,$(TB_MODEL_STAMP)))

# Reset in mid-traffic with jobs with and without LEAF
$(eval $(call top_test,top-reset-leaf,default,$(seed_reset_leaf),+test=reset $(TB_STRESS),$(TB_CASES)/invalid_descriptors.jobs $(TBN_PC),$(TB_MODEL_STAMP)))

# Aborts swept across the result write of a decode with LEAF
$(eval $(call top_test,top-abort-sweep-decleaf,default,$(seed_abort_sweep_decleaf),+test=abort_sweep +sweep=decleaf $(TB_SWEEP_MEM),$(TB_SWEEP),$(TB_MODEL_STAMP)))
