[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top tt_dedup_alloc_formal -f rtl.f tt_dedup_alloc_formal.sv
prep -top tt_dedup_alloc_formal

[files]
rtl.f
tt_dedup_alloc_formal.sv
