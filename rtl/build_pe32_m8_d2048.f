-f rtl/smn_npu.f
-GNUM_PE=32
-GPE_MULTS=8
-GSPAD_DEPTH=2048
