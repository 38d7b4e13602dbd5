[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top tt_axis_slice_formal -f rtl.f tt_axis_slice_formal.sv
prep -top tt_axis_slice_formal

[files]
rtl.f
tt_axis_slice_formal.sv
