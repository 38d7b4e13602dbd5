[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top tt_cfg_formal -f rtl.f tt_cfg_formal.sv
prep -top tt_cfg_formal

[files]
rtl.f
tt_cfg_formal.sv
