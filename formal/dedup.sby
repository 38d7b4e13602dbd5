[tasks]
slots
final
survivors

[options]
slots: mode bmc
slots: depth 9
final: mode prove
survivors: mode bmc
survivors: depth 9

[engines]
slots: abc bmc3
final: abc pdr
survivors: abc bmc3

[script]
slots: read_slang -D FORMAL -G CHECK=1 --top tt_dedup_formal -f rtl.f tt_dedup_formal.sv
final: read_slang -D FORMAL -G CHECK=2 --top tt_dedup_formal -f rtl.f tt_dedup_formal.sv
survivors: read_slang -D FORMAL -G CHECK=3 --top tt_dedup_formal -f rtl.f tt_dedup_formal.sv
prep -top tt_dedup_formal

[files]
rtl.f
tt_dedup_formal.sv
