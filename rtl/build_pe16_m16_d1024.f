-f rtl/smn_npu.f
-GNUM_PE=16
-GPE_MULTS=16
-GSPAD_DEPTH=1024
