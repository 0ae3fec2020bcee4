[options]
mode prove
depth 16
timeout 600

[engines]
smtbmc yices

[script]
read_slang smn_spad_arb.v smn_spad_grant.v smn_spad_buffer.v smn_spad_grant_formal.sv --top smn_spad_grant_formal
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
