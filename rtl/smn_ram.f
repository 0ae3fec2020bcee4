+incdir+rtl
rtl/smn_ram_1r1w.v
rtl/smn_ram_sp.v
rtl/smn_fifo.v
