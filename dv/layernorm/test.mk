# square root unit against the definition
TESTS += ln_isqrt
ln_isqrt_TOP := smn_isqrt
ln_isqrt_RTL := +incdir+rtl rtl/smn_isqrt.v
ln_isqrt_CPP := dv/layernorm/tb_isqrt.cpp dv/model/smn_arith.cpp
ln_isqrt_FLAGS := -GTAG_W=24 -LDFLAGS -lz
ln_isqrt_SEED := 41

# the unit against the reference arithmetic, with a model of its scratchpad port
LN_SCENARIOS := hidden extremes random inplace backtoback stalls abort reset poison throughput ties buffered

ln_TOP := smn_layernorm
ln_RTL := -f rtl/smn_layernorm.f -f rtl/smn_ram.f -f rtl/smn_models.f rtl/checkers/smn_layernorm_chk.sv
ln_CPP := dv/layernorm/tb_layernorm.cpp dv/model/smn_arith.cpp
ln_FLAGS := -LDFLAGS -lz

define ln_test_rule
TESTS += ln_$(1)
ln_$(1)_MODEL := ln
ln_$(1)_ARGS := +scenario=$(1)
endef
$(foreach scenario,$(LN_SCENARIOS),$(eval $(call ln_test_rule,$(scenario))))

ln_hidden_SEED := 51
ln_extremes_SEED := 52
ln_random_SEED := 53
ln_inplace_SEED := 54
ln_stalls_SEED := 55
ln_abort_SEED := 56
ln_reset_SEED := 57
ln_poison_SEED := 58
ln_throughput_SEED := 59
ln_backtoback_SEED := 60
ln_ties_SEED := 61
ln_buffered_SEED := 62
