[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top tt_link_input_formal -f rtl.f tt_link_input_formal.sv
prep -top tt_link_input_formal

[files]
rtl.f
tt_link_input_formal.sv
