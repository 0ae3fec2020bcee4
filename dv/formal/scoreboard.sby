[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -I . smn_scoreboard.v smn_scoreboard_formal.sv --top smn_scoreboard_formal
prep -top smn_scoreboard_formal
setundef -anyseq

[files]
../../rtl/smn_defs.vh
../../rtl/smn_scoreboard.v
smn_scoreboard_formal.sv
