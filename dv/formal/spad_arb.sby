[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang smn_spad_arb.v smn_spad_arb_formal.sv --top smn_spad_arb_formal
prep -top smn_spad_arb_formal
setundef -anyseq

[files]
../../rtl/smn_spad_arb.v
smn_spad_arb_formal.sv
