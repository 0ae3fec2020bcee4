CTRL_TESTS := ctrl_regs ctrl_ring ctrl_desc ctrl_errors ctrl_reset ctrl_random ctrl_events \
	ctrl_drain ctrl_random_events ctrl_reset_wait ctrl_reset_fetch ctrl_tail_back ctrl_size_write \
	ctrl_withdraw_record ctrl_withdraw_fetch
TESTS += $(CTRL_TESTS)

$(foreach test,$(CTRL_TESTS),$(eval $(test)_MODEL := ctrl))
ctrl_random_SEED := 7
ctrl_random_events_SEED := 11

ctrl_TOP := smn_ctrl_tb
ctrl_RTL := +incdir+rtl rtl/smn_regs.v rtl/smn_cmdq.v rtl/smn_errmgr.v \
	rtl/checkers/smn_regs_chk.sv rtl/checkers/smn_cmdq_chk.sv rtl/checkers/smn_errmgr_chk.sv \
	dv/ctrl/smn_ctrl_tb.v
ctrl_CPP := dv/ctrl/ctrl_test.cpp dv/ctrl/ctrl_env.cpp
ctrl_FLAGS := -CFLAGS -I$(CURDIR)/dv/ctrl
