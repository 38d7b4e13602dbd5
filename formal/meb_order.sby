[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -G ORDER=1 --top tt_meb_formal -f rtl.f tt_meb_formal.sv
prep -top tt_meb_formal

[files]
rtl.f
tt_meb_formal.sv
