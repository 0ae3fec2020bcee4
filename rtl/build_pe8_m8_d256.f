-f rtl/smn_npu.f
-GNUM_PE=8
-GPE_MULTS=8
-GSPAD_DEPTH=256
