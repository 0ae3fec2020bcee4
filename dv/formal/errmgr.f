+incdir+rtl
rtl/smn_errmgr.v
rtl/checkers/smn_errmgr_chk.sv
dv/formal/smn_errmgr_formal.sv
dv/formal/tb_errmgr.sv
