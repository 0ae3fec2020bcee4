+incdir+rtl
rtl/smn_accum.v
