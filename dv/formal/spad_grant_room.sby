[options]
mode bmc
depth 60
timeout 600

[engines]
abc bmc3

[script]
read_slang -G ROOM_KEPT=0 smn_spad_arb.v smn_spad_grant.v smn_spad_grant_formal.sv --top smn_spad_grant_formal
prep -top smn_spad_grant_formal
setundef -anyseq

[files]
../../rtl/smn_spad_arb.v
../../rtl/smn_spad_grant.v
smn_spad_grant_formal.sv
