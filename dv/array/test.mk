# one build per (NUM_PE, PE_MULTS) pair

ARRAY_SIZES := 8_8 16_16 32_32 8_32 32_8 8_16 16_8 16_32 32_16
ARRAY_SCENARIOS := random extremes throughput pending_bias abort heads latency

array_size_name = pe$(word 1,$(subst _, ,$(1)))_m$(word 2,$(subst _, ,$(1)))

define array_size_rule
array_$(call array_size_name,$(1))_TOP := smn_array
array_$(call array_size_name,$(1))_RTL := -f rtl/smn_array.f rtl/checkers/smn_array_chk.sv
array_$(call array_size_name,$(1))_CPP := dv/array/tb_array.cpp
array_$(call array_size_name,$(1))_FLAGS := \
	-GNUM_PE=$(word 1,$(subst _, ,$(1))) -GPE_MULTS=$(word 2,$(subst _, ,$(1))) \
	-CFLAGS -DARRAY_NUM_PE=$(word 1,$(subst _, ,$(1))) -CFLAGS -DARRAY_PE_MULTS=$(word 2,$(subst _, ,$(1)))
endef
$(foreach size,$(ARRAY_SIZES),$(eval $(call array_size_rule,$(size))))

define array_test_rule
TESTS += array_$(2)_$(call array_size_name,$(1))
array_$(2)_$(call array_size_name,$(1))_MODEL := array_$(call array_size_name,$(1))
array_$(2)_$(call array_size_name,$(1))_ARGS := +scenario=$(2)
endef
$(foreach size,$(ARRAY_SIZES),$(foreach scenario,$(ARRAY_SCENARIOS), \
	$(eval $(call array_test_rule,$(size),$(scenario)))))

# random traffic on two more seeds
define array_seed_rule
TESTS += array_random_seed$(2)_$(call array_size_name,$(1))
array_random_seed$(2)_$(call array_size_name,$(1))_MODEL := array_$(call array_size_name,$(1))
array_random_seed$(2)_$(call array_size_name,$(1))_ARGS := +scenario=random
array_random_seed$(2)_$(call array_size_name,$(1))_SEED := $(2)
endef
$(foreach size,$(ARRAY_SIZES),$(foreach seed,2 3, \
	$(eval $(call array_seed_rule,$(size),$(seed)))))

# every operand and sign control of one multiplier
TESTS += array_bim_mult
array_bim_mult_TOP := smn_bim_mult
array_bim_mult_RTL := rtl/smn_bim_mult.v
array_bim_mult_CPP := dv/array/tb_bim_mult.cpp
