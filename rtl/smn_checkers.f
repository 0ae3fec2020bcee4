rtl/checkers/smn_accum_chk.sv
rtl/checkers/smn_array_chk.sv
rtl/checkers/smn_requant_chk.sv
rtl/checkers/smn_softmax_chk.sv
rtl/checkers/smn_cmdproc_chk.sv
rtl/checkers/smn_cmdq_chk.sv
rtl/checkers/smn_dma_chk.sv
rtl/checkers/smn_errmgr_chk.sv
rtl/checkers/smn_regs_chk.sv
rtl/checkers/smn_spad_bank_chk.sv
rtl/checkers/smn_spad_chk.sv
rtl/checkers/smn_layernorm_chk.sv
rtl/checkers/smn_npu_top_chk.sv
rtl/checkers/smn_fifo_chk.sv
rtl/checkers/smn_spad_events_chk.sv
rtl/checkers/smn_spad_arb_chk.sv
rtl/checkers/smn_spad_grant_chk.sv
rtl/checkers/smn_scoreboard_chk.sv
rtl/checkers/smn_cover.sv
