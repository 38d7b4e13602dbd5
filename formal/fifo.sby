[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -D FORMAL -G DEPTH=3 --top tt_fifo_formal -f rtl.f tt_fifo_formal.sv
depth4: read_slang -D FORMAL -G DEPTH=4 --top tt_fifo_formal -f rtl.f tt_fifo_formal.sv
prep -top tt_fifo_formal

[files]
rtl.f
tt_fifo_formal.sv
