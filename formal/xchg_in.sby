[tasks]
small
default
cover

[options]
small: mode prove
small: depth 10
default: mode prove
default: depth 3
cover: mode cover
cover: depth 60

[engines]
small: smtbmc yices
default: smtbmc bitwuzla
cover: smtbmc yices

[script]
small: read_slang -D FORMAL --top tt_xchg_in_formal -f rtl.f tt_xchg_in_formal.sv
default: read_slang -D FORMAL -G LAYERS=6 -G EVENTS=16 -G SIDE=1 -G DEADLINE_MAX=65535 --top tt_xchg_in_formal -f rtl.f tt_xchg_in_formal.sv
cover: read_slang -D FORMAL --top tt_xchg_in_formal -f rtl.f tt_xchg_in_formal.sv
prep -top tt_xchg_in_formal

[files]
rtl.f
tt_xchg_in_formal.sv
