rtl/tt_pkg.sv
rtl/tt_fit_tables.sv
rtl/tt_mult_csa.sv
rtl/tt_fit.sv
dv/unit/fit/tb_fit.sv
