+incdir+rtl
-f rtl/smn_regs.f
-f rtl/smn_errmgr.f
-f rtl/smn_cmdproc.f
-f rtl/smn_dma.f
-f rtl/smn_spad.f
-f rtl/smn_array.f
-f rtl/smn_accum.f
-f rtl/smn_requant.f
-f rtl/smn_softmax.f
-f rtl/smn_layernorm.f
-f rtl/smn_ram.f
rtl/smn_npu_top.v
--top smn_npu_top
