+incdir+rtl
rtl/smn_secded_dec.v
rtl/smn_secded_enc.v
rtl/smn_scrubber.v
rtl/smn_spad.v
rtl/smn_spad_arb.v
rtl/smn_spad_bank.v
rtl/smn_spad_corr.v
rtl/smn_spad_events.v
rtl/smn_spad_port.v
rtl/smn_spad_wack.v
rtl/smn_spad_grant.v
rtl/smn_spad_buffer.v
rtl/smn_spad_room.v
