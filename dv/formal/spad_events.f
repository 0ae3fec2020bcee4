+incdir+rtl
rtl/smn_spad_events.v
rtl/smn_spad_port.v
rtl/smn_spad_room.v
rtl/checkers/smn_spad_events_chk.sv
dv/formal/smn_spad_events_formal.sv
dv/formal/tb_spad_events.sv
