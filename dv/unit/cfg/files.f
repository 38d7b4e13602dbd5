rtl/tt_pkg.sv
rtl/tt_cfg.sv
dv/model/tt_model_pkg.sv
dv/model/tt_xchg_model_pkg.sv
