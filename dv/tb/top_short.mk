# Top-level tests of short-code decoding

# Named seeds
seed_short_codes := 701
seed_short_codes_small := 702
seed_short_invalid := 703
seed_short_invalid_small := 704
seed_short_order := 705
seed_short_order_small := 706
seed_load_small := 707

TBR_ORDER_MEM := +mem_latency=30 +mem_stall=10

# Every A and QM at high SNR, E from A to 1,024 and 8,192, SCALE 0 to 7, and the fields a short job ignores
$(eval $(call top_test,top-short-codes,default,$(seed_short_codes),+test=jobs $(TB_STRESS),$(TB_JOBS)/short_codes.jobs,$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-short-codes-small,small,$(seed_short_codes_small),+test=jobs $(TB_STRESS),$(TB_JOBS)/short_codes.jobs,$(TB_MODEL_STAMP)))

# Each INVALID rule of short codes, with the combining contexts read before and after and a held context
# accumulated on afterwards
$(eval $(call top_test,top-short-invalid,default,$(seed_short_invalid),+test=steps $(TB_STRESS),$(TB_JOBS)/short_invalid.jobs,$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-short-invalid-small,small,$(seed_short_invalid_small),+test=steps $(TB_STRESS),$(TB_JOBS)/short_invalid.jobs,$(TB_MODEL_STAMP)))

# Short jobs between polar decodes on one ring and across rings, posted at once, with the read order checked
$(eval $(call top_test,top-short-order,default,$(seed_short_order),+test=short_order $(TBR_ORDER_MEM),$(TB_JOBS)/short_order.jobs,$(TB_MODEL_STAMP)))
$(eval $(call top_test,top-short-order-small,small,$(seed_short_order_small),+test=short_order $(TBR_ORDER_MEM),$(TB_JOBS)/short_order.jobs,$(TB_MODEL_STAMP)))

# The small build's slot: 24 decodes at L = 4 and 64 short-code jobs
$(eval $(call top_test,top-load-small,small,$(seed_load_small),+test=load +mem_stall=20 +watchdog=1000000,$(TB_JOBS)/top_load.jobs,$(TB_MODEL_STAMP)))
