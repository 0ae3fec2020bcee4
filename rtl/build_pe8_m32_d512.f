-f rtl/smn_npu.f
-GNUM_PE=8
-GPE_MULTS=32
-GSPAD_DEPTH=512
