[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -I . smn_dma_fifo.v smn_dma_fifo_formal.sv --top smn_dma_fifo_formal
prep -top smn_dma_fifo_formal

[files]
../../rtl/smn_dma_fifo.v
smn_dma_fifo_formal.sv
