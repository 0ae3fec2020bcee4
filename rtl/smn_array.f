+incdir+rtl
rtl/smn_act_stream.v
rtl/smn_array.v
rtl/smn_bim_mult.v
rtl/smn_pe.v
rtl/smn_tile_loader.v
