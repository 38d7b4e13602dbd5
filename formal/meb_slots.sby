[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top tt_meb_formal -f rtl.f tt_meb_formal.sv
prep -top tt_meb_formal

[files]
rtl.f
tt_meb_formal.sv
