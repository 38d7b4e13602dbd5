[tasks]
order
retire

[options]
mode prove

[engines]
abc pdr

[script]
order: read_slang -D FORMAL -G EVENTS=2 -G LAYERS=1 --top tt_event_seq_formal -f rtl.f tt_event_seq_formal.sv
retire: read_slang -D FORMAL -G EVENTS=2 -G LAYERS=1 -G PROGRESS=1 --top tt_event_seq_formal -f rtl.f tt_event_seq_formal.sv
prep -top tt_event_seq_formal

[files]
rtl.f
tt_event_seq_formal.sv
