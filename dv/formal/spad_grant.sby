[options]
mode bmc
depth 34
timeout 600

[engines]
smtbmc yices

[script]
read_slang smn_spad_arb.v smn_spad_grant.v smn_spad_grant_formal.sv --top smn_spad_grant_formal
prep -top smn_spad_grant_formal
setundef -anyseq

[files]
../../rtl/smn_spad_arb.v
../../rtl/smn_spad_grant.v
smn_spad_grant_formal.sv
