# dma testbench: one build, every scenario on three seeds

DMA_SCENARIOS := load store weight outstanding errors timeout poison reset \
	load_stream store_stream load_priority store_release events timeout_edge load_wack \
	spad_contract weight_wack weight_last record_timeout
DMA_SEEDS := 1 2 3

dma_TOP := smn_dma
dma_RTL := -f rtl/smn_dma.f -f rtl/smn_ram.f -f rtl/smn_models.f rtl/checkers/smn_dma_chk.sv \
	rtl/checkers/smn_fifo_chk.sv
dma_CPP := dv/dma/tb_dma.cpp
dma_FLAGS := -LDFLAGS -lz

define dma_test_rule
TESTS += dma_$(1)_s$(2)
dma_$(1)_s$(2)_MODEL := dma
dma_$(1)_s$(2)_SEED := $(2)
dma_$(1)_s$(2)_ARGS := +scenario=$(1)
endef
$(foreach scenario,$(DMA_SCENARIOS),$(foreach seed,$(DMA_SEEDS), \
	$(eval $(call dma_test_rule,$(scenario),$(seed)))))
