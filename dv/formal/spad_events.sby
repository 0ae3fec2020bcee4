[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -I . smn_spad_events.v smn_spad_port.v smn_spad_room.v smn_spad_events_formal.sv --top smn_spad_events_formal
prep -top smn_spad_events_formal
setundef -anyseq

[files]
../../rtl/smn_defs.vh
../../rtl/smn_spad_events.v
../../rtl/smn_spad_port.v
../../rtl/smn_spad_room.v
smn_spad_events_formal.sv
