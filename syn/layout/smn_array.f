-f rtl/smn_array.f
-GNUM_PE=8
-GPE_MULTS=8
