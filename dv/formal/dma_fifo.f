rtl/smn_dma_fifo.v
rtl/checkers/smn_dma_fifo_chk.sv
dv/formal/smn_dma_fifo_formal.sv
dv/formal/tb_dma_fifo.sv
