+incdir+rtl
rtl/smn_scoreboard.v
rtl/checkers/smn_scoreboard_chk.sv
dv/formal/smn_scoreboard_formal.sv
dv/formal/tb_scoreboard.sv
