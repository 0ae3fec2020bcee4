-f rtl/smn_requant.f
-GNUM_PE=8
