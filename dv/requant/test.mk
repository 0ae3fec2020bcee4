REQUANT_RTL := -f rtl/smn_accum.f -f rtl/smn_requant.f -f rtl/smn_ram.f -f rtl/smn_models.f \
	rtl/checkers/smn_accum_chk.sv rtl/checkers/smn_requant_chk.sv dv/requant/smn_requant_tb.v
REQUANT_CPP := dv/requant/requant_main.cpp dv/model/smn_arith.cpp

requant_TOP := smn_requant_tb
requant_RTL := $(REQUANT_RTL)
requant_CPP := $(REQUANT_CPP)
requant_FLAGS := -LDFLAGS -lz

requant_pe8_TOP := smn_requant_tb
requant_pe8_RTL := $(REQUANT_RTL)
requant_pe8_CPP := $(REQUANT_CPP)
requant_pe8_FLAGS := -GNUM_PE=8 -LDFLAGS -lz

requant_pe16_TOP := smn_requant_tb
requant_pe16_RTL := $(REQUANT_RTL)
requant_pe16_CPP := $(REQUANT_CPP)
requant_pe16_FLAGS := -GNUM_PE=16 -LDFLAGS -lz

REQUANT_TESTS := requant_arith requant_traffic requant_parity requant_parity_pair requant_abort requant_reset requant_poison \
	requant_latency
TESTS += $(REQUANT_TESTS) requant_pe8 requant_pe16
$(foreach test,$(REQUANT_TESTS),$(eval $(test)_MODEL := requant))
requant_arith_SEED := 11
requant_traffic_SEED := 12
requant_parity_SEED := 13
requant_parity_pair_SEED := 18
requant_abort_SEED := 14
requant_reset_SEED := 15
requant_poison_SEED := 18
requant_latency_SEED := 19
requant_pe8_SEED := 16
requant_pe16_SEED := 17
