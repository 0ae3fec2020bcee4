+incdir+rtl
rtl/smn_crc32.v
rtl/smn_dma.v
rtl/smn_dma_burst.v
rtl/smn_dma_rd.v
rtl/smn_dma_rd_rsp.v
rtl/smn_dma_track.v
rtl/smn_dma_weight.v
rtl/smn_dma_wr.v
