[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -I . smn_fifo.v smn_fifo_formal.sv --top smn_fifo_formal
prep -top smn_fifo_formal

[files]
../../rtl/smn_fifo.v
smn_fifo_formal.sv
