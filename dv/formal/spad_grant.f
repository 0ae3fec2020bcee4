rtl/smn_spad_arb.v
rtl/smn_spad_grant.v
rtl/smn_spad_buffer.v
rtl/checkers/smn_spad_arb_chk.sv
rtl/checkers/smn_spad_grant_chk.sv
dv/formal/smn_spad_grant_formal.sv
dv/formal/tb_spad_grant.sv
