# DMA unit tests, one simulation each
DMA_TESTS := random errors rd_stalled_client outstanding throughput reset unaligned rows
DMA_RTL_F ?= rtl/dma/dma.f

UNIT_TESTS += $(addprefix test-dma-,$(subst _,-,$(DMA_TESTS)))

define dma_test
test-dma-$(subst _,-,$(1)):
	@$$(RUN_TEST) $$@ $$(RESULTS) -- $$(call sim_run,-Irtl -f rtl/common/common.f -f $$(DMA_RTL_F) -f dv/unit/dma/dma.f $$(call sim_rand_state,7,ogc_dma) +test=$(1),tb_dma,1)
endef

$(foreach test,$(DMA_TESTS),$(eval $(call dma_test,$(test))))
