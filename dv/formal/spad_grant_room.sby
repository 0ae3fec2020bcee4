[options]
mode bmc
depth 40
timeout 1800

[engines]
abc bmc3

[script]
read_slang -G ROOM_KEPT=0 smn_spad_arb.v smn_spad_grant.v smn_spad_buffer.v smn_spad_grant_formal.sv --top smn_spad_grant_formal
prep -top smn_spad_grant_formal
# the next-group select of a carried request reads past the last group, and
# its x bits would stop the AIGER model
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/smn_spad_arb.v
../../rtl/smn_spad_grant.v
../../rtl/smn_spad_buffer.v
smn_spad_grant_formal.sv
