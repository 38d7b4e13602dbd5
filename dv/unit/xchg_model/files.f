dv/model/tt_model_pkg.sv
dv/model/tt_xchg_model_pkg.sv
dv/model/tt_track_xchg_model_pkg.sv
dv/tb/tt_tb_pkg.sv
dv/unit/xchg_model/tb_xchg_model.sv
dv/unit/xchg_model/tb_track_released.sv
