[tasks]
slots
claims
final
survivors

[options]
slots: mode prove
slots: depth 1
claims: mode bmc
claims: depth 8
final: mode prove
survivors: mode bmc
survivors: depth 9

[engines]
slots: smtbmc bitwuzla
claims: abc bmc3
final: abc pdr
survivors: abc bmc3

[script]
slots: read_slang -D FORMAL -G CHECK=5 --top tt_dedup_formal -f rtl.f tt_dedup_formal.sv
claims: read_slang -D FORMAL -G CHECK=1 --top tt_dedup_formal -f rtl.f tt_dedup_formal.sv
final: read_slang -D FORMAL -G CHECK=2 --top tt_dedup_formal -f rtl.f tt_dedup_formal.sv
survivors: read_slang -D FORMAL -G CHECK=3 --top tt_dedup_formal -f rtl.f tt_dedup_formal.sv
prep -top tt_dedup_formal
# The proofs replace the allocator by a cut point and assume its proved contract on the outputs.
slots: cutpoint w:u_dedup.u_alloc.rsv_valid_o w:u_dedup.u_alloc.rsv_slot_o w:u_dedup.u_alloc.avail_o w:u_dedup.u_alloc.short_o
final: cutpoint w:u_dedup.u_alloc.rsv_valid_o w:u_dedup.u_alloc.rsv_slot_o w:u_dedup.u_alloc.avail_o w:u_dedup.u_alloc.short_o
opt_clean

[files]
rtl.f
tt_dedup_formal.sv
