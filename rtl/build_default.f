-f rtl/smn_npu.f
