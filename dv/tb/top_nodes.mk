# Top-level tests of simplified-node decoding and of LEAF

# Named seeds
seed_node_pc := 501
seed_node_pc_small := 502
seed_node_levels := 503
seed_node_levels_small := 504
seed_latency_nodes := 505
seed_reset_leaf := 506
seed_abort_sweep_decleaf := 507
seed_node_wide := 508
seed_node_wide_small := 509
seed_node_wide_pc := 510
seed_node_wide_pc_small := 511

TBN_PC := $(TB_JOBS)/node_codes.jobs
TBN_LEVELS := $(TB_JOBS)/node_levels.jobs
TBN_WIDE := $(TB_JOBS)/node_wide.jobs
TBN_WIDE_PC := $(TB_JOBS)/node_wide_pc.jobs

# Parity-check codes with and without LEAF at L = 1, 2, 4 and 8 (INVALID at L = 8 on the small build)
$(eval $(call top_test,top-node-pc,default,$(seed_node_pc),+test=jobs $(TB_STRESS),$(TBN_PC),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-node-pc-small,small,$(seed_node_pc_small),+test=jobs $(TB_STRESS),$(TBN_PC),$(TB_MODEL_STAMP)))

# Nodes at levels 1 to 8 at every list size, with tied and saturating penalties
$(eval $(call top_test,top-node-levels,default,$(seed_node_levels),+test=jobs $(TB_STRESS),$(TBN_LEVELS),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-node-levels-small,small,$(seed_node_levels_small),+test=jobs $(TB_STRESS),$(TBN_LEVELS),$(TB_MODEL_STAMP)))

# Rate-1 and SPC nodes at every level and list size, payload bits in node rows at L = 8, ties and saturation
$(eval $(call top_test,top-node-wide,default,$(seed_node_wide),+test=jobs $(TB_STRESS),$(TBN_WIDE),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-node-wide-small,small,$(seed_node_wide_small),+test=jobs $(TB_STRESS),$(TBN_WIDE),$(TB_MODEL_STAMP)))

# Parity-check leaves inside would-be rate-1 and SPC nodes, with and without LEAF
$(eval $(call top_test,top-node-wide-pc,default,$(seed_node_wide_pc),+test=jobs $(TB_STRESS),$(TBN_WIDE_PC),$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-node-wide-pc-small,small,$(seed_node_wide_pc_small),+test=jobs $(TB_STRESS),$(TBN_WIDE_PC),$(TB_MODEL_STAMP)))

# The latency code at L = 8 without LEAF against 2,300 cycles
$(eval $(call top_test,top-latency-nodes,default,$(seed_latency_nodes),+test=latency +ring_mode=one,$(TB_JOBS)/top_latency_nodes.jobs,$(TB_MODEL_STAMP)))

# Reset in mid-traffic with jobs with and without LEAF
$(eval $(call top_test,top-reset-leaf,default,$(seed_reset_leaf),+test=reset $(TB_STRESS),$(TB_CASES)/invalid_descriptors.jobs $(TBN_PC),$(TB_MODEL_STAMP)))

# Aborts swept across the result write of a decode with LEAF
$(eval $(call top_test,top-abort-sweep-decleaf,default,$(seed_abort_sweep_decleaf),+test=abort_sweep +sweep=decleaf $(TB_SWEEP_MEM),$(TB_SWEEP),$(TB_MODEL_STAMP)))
