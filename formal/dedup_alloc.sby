[tasks]
ports3
ports2

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
ports3: read_slang -D FORMAL -G PORTS=3 -G SLOTS=19 --top tt_dedup_alloc_formal tt_dedup_alloc.sv tt_dedup_alloc_formal.sv
ports2: read_slang -D FORMAL -G PORTS=2 -G SLOTS=16 --top tt_dedup_alloc_formal tt_dedup_alloc.sv tt_dedup_alloc_formal.sv
prep -top tt_dedup_alloc_formal

[files]
tt_dedup_alloc.sv
tt_dedup_alloc_formal.sv
