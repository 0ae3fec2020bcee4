# scratchpad testbench, default depth and the smallest depth

SPAD_RTL := +incdir+rtl dv/spad/smn_spad_tb.sv \
	rtl/smn_spad.v rtl/smn_spad_bank.v rtl/smn_spad_arb.v rtl/smn_spad_port.v \
	rtl/smn_spad_events.v rtl/smn_spad_corr.v rtl/smn_spad_wack.v rtl/smn_spad_grant.v rtl/smn_spad_buffer.v rtl/smn_spad_room.v rtl/smn_scrubber.v rtl/smn_secded_enc.v rtl/smn_secded_dec.v \
	rtl/smn_ram_sp.v rtl/models/fakeram7_2048x39.v \
	rtl/checkers/smn_spad_chk.sv rtl/checkers/smn_spad_bank_chk.sv rtl/checkers/smn_spad_grant_chk.sv \
	rtl/checkers/smn_spad_arb_chk.sv
SPAD_TESTS := random contention sweep reset scrub events words erw stream carry rate

spad_d2048_TOP := smn_spad_tb
spad_d2048_RTL := $(SPAD_RTL)
spad_d2048_CPP := dv/spad/spad_main.cpp
spad_d2048_FLAGS := +1364-2005ext+v -GSPAD_DEPTH=2048 -CFLAGS -DSPAD_DEPTH=2048

spad_d256_TOP := smn_spad_tb
spad_d256_RTL := $(SPAD_RTL)
spad_d256_CPP := dv/spad/spad_main.cpp
spad_d256_FLAGS := +1364-2005ext+v -GSPAD_DEPTH=256 -CFLAGS -DSPAD_DEPTH=256

define spad_test_rule
TESTS += spad_$(1) spad_$(1)_d256
spad_$(1)_MODEL := spad_d2048
spad_$(1)_d256_MODEL := spad_d256
endef
$(foreach test,$(SPAD_TESTS),$(eval $(call spad_test_rule,$(test))))

# RAM wrappers and macro models
TESTS += spad_ram
spad_ram_TOP := smn_ram_tb
spad_ram_RTL := dv/spad/smn_ram_tb.v rtl/smn_ram_sp.v rtl/smn_ram_1r1w.v \
	rtl/models/fakeram7_2048x39.v rtl/models/fakeregfile_64x64.v
spad_ram_CPP := dv/spad/ram_main.cpp
spad_ram_FLAGS := +1364-2005ext+v
