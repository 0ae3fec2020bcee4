+incdir+rtl
rtl/smn_errmgr.v
