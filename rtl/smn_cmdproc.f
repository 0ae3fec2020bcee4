+incdir+rtl
rtl/smn_cmdproc.v
rtl/smn_cmdproc_dispatch.v
rtl/smn_cmdproc_decode.v
rtl/smn_cmdproc_check.v
rtl/smn_cmdproc_range.v
rtl/smn_cmdproc_fetch.v
rtl/smn_cmdproc_wtload.v
rtl/smn_scoreboard.v
rtl/smn_tile_seq.v
