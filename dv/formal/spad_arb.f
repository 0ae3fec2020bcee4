rtl/smn_spad_arb.v
rtl/checkers/smn_spad_arb_chk.sv
dv/formal/smn_spad_arb_formal.sv
dv/formal/tb_spad_arb.sv
