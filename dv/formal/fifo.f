rtl/smn_fifo.v
rtl/checkers/smn_fifo_chk.sv
dv/formal/smn_fifo_formal.sv
dv/formal/tb_fifo.sv
