SOFTMAX_RTL := -f rtl/smn_softmax.f -f rtl/smn_ram.f -f rtl/smn_models.f \
	rtl/checkers/smn_softmax_chk.sv

softmax_TOP := smn_softmax
softmax_RTL := $(SOFTMAX_RTL)
softmax_CPP := dv/softmax/softmax_main.cpp dv/model/smn_arith.cpp
softmax_FLAGS := -LDFLAGS -lz

SOFTMAX_TESTS := softmax_rows softmax_keys softmax_equal softmax_stall softmax_abort \
	softmax_reset softmax_poison softmax_throughput softmax_buffered
TESTS += $(SOFTMAX_TESTS)
$(foreach test,$(SOFTMAX_TESTS),$(eval $(test)_MODEL := softmax))
softmax_rows_SEED := 21
softmax_keys_SEED := 22
softmax_equal_SEED := 23
softmax_stall_SEED := 24
softmax_abort_SEED := 25
softmax_reset_SEED := 26
softmax_poison_SEED := 27
softmax_throughput_SEED := 28
softmax_buffered_SEED := 29

# the reciprocal alone, over every 17-bit sum
TESTS += softmax_recip
softmax_recip_TOP := smn_recip
softmax_recip_RTL := rtl/smn_recip.v
softmax_recip_CPP := dv/softmax/recip_main.cpp
