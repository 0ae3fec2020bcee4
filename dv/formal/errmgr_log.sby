[options]
mode bmc
depth 24
timeout 600

[engines]
abc bmc3

[script]
read_slang -I . -G CHECK_GATE=0 smn_errmgr.v smn_errmgr_formal.sv --top smn_errmgr_formal
prep -top smn_errmgr_formal
setundef -anyseq

[files]
../../rtl/smn_defs.vh
../../rtl/smn_errmgr.v
smn_errmgr_formal.sv
