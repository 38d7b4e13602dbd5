rtl/lint_waivers.vlt
rtl/tt_pkg.sv
rtl/tt_projection.sv
rtl/tt_mult_csa.sv
rtl/tt_xchg_in.sv
