+incdir+rtl
rtl/smn_recip.v
rtl/smn_softmax.v
rtl/smn_softmax_exp.v
rtl/smn_softmax_max.v
rtl/smn_softmax_norm.v
