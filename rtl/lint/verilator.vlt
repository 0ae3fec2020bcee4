`verilator_config

lint_off -rule UNUSEDSIGNAL -file "rtl/smn_npu_top.v" -match "*_rsp_poison*"  // the scratchpad reports a poisoned read itself, so compute requesters ignore the flag
lint_off -rule UNUSEDSIGNAL -file "rtl/smn_requant.v" -match "*rqr_rsp_data*"  // a residual row is NUM_PE bytes, so builds below 32 elements leave the top of the 32-byte read unused
lint_off -rule UNUSEDSIGNAL -file "rtl/smn_npu_top.v" -match "*dmaw_wack*"  // the DMA counts its own load writes and does not take the scratchpad's acknowledgements yet
lint_off -rule UNUSEDSIGNAL -file "rtl/smn_npu_top.v" -match "*rqw_wack*"  // the requantizer does not wait for its write acknowledgements yet
