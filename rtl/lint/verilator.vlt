`verilator_config

lint_off -rule UNUSEDSIGNAL -file "rtl/smn_npu_top.v" -match "*_rsp_poison*"  // the scratchpad reports a poisoned read itself, so compute requesters ignore the flag
lint_off -rule UNUSEDSIGNAL -file "rtl/smn_requant.v" -match "*rqr_rsp_data*"  // a residual row is NUM_PE bytes, so builds below 32 elements leave the top of the 32-byte read unused
