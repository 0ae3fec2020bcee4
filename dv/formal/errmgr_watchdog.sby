[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -I . -G CHECK_LOG=0 -G CHECK_GATE=0 -G CHECK_WATCHDOG=1 smn_errmgr.v smn_errmgr_formal.sv --top smn_errmgr_formal
prep -top smn_errmgr_formal
setundef -anyseq

[files]
../../rtl/smn_defs.vh
../../rtl/smn_errmgr.v
smn_errmgr_formal.sv
