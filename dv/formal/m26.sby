[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . smn_scoreboard.v smn_scoreboard_m26.v m26_miter.sv
prep -top m26_miter
memory_map
opt_clean
# both copies power up alike
zinit -all

[files]
smn_defs.vh
smn_scoreboard.v
smn_scoreboard_m26.v
m26_miter.sv
