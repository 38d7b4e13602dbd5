rtl/tt_pkg.sv
rtl/tt_projection.sv
rtl/tt_mult_csa.sv
rtl/tt_xchg_in.sv
dv/model/tt_model_pkg.sv
dv/model/tt_xchg_model_pkg.sv
