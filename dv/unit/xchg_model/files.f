dv/model/tt_model_pkg.sv
dv/model/tt_xchg_model_pkg.sv
dv/unit/xchg_model/tb_xchg_model.sv
