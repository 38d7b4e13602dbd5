rtl/tt_pkg.sv
rtl/tt_cfg.sv
