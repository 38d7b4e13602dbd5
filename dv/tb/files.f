+incdir+dv/tb
dv/tb/tb_waivers.vlt
-f rtl/tt_default.f
-f rtl/common/macros/models.f
dv/model/tt_model_pkg.sv
dv/model/tt_xchg_model_pkg.sv
dv/model/tt_track_xchg_model_pkg.sv
dv/tb/tt_tb_pkg.sv
dv/tb/tt_tb_ring_pkg.sv
dv/tb/tb_top.sv
