+incdir+rtl
rtl/smn_cmdq.v
rtl/smn_regs.v
