+incdir+rtl
rtl/smn_requant.v
rtl/smn_requant_lane.v
