+incdir+rtl
rtl/smn_isqrt.v
rtl/smn_layernorm.v
rtl/smn_layernorm_lane.v
rtl/smn_layernorm_norm.v
rtl/smn_layernorm_stats.v
