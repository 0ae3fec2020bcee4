`verilator_config

lint_off -rule UNUSEDSIGNAL -file "rtl/smn_npu_top.v" -match "*_rsp_poison*"  // the scratchpad reports a poisoned read itself, so compute requesters ignore the flag
lint_off -rule UNUSEDSIGNAL -file "rtl/smn_npu_top.v" -match "*smx_*"  // softmax and layer norm are not placed yet, so their scratchpad responses are unused
lint_off -rule UNUSEDSIGNAL -file "rtl/smn_npu_top.v" -match "*lnm_*"  // softmax and layer norm are not placed yet, so their scratchpad responses are unused
lint_off -rule UNUSEDSIGNAL -file "rtl/smn_requant.v" -match "*rqr_rsp_data*"  // a residual row is NUM_PE bytes, so builds below 32 elements leave the top of the 32-byte read unused
lint_off -rule UNUSEDSIGNAL -file "rtl/smn_npu_top.v" -match "*dmaw_wack*"  // the DMA counts its own load writes and does not take the scratchpad's acknowledgements yet
lint_off -rule UNUSEDSIGNAL -file "rtl/smn_npu_top.v" -match "*erw_req_ready*"  // the error manager does not rewrite words yet, so its port is tied off
lint_off -rule UNUSEDSIGNAL -file "rtl/smn_npu_top.v" -match "*spad_idle*"  // the error manager's drain does not wait for the scratchpad yet
