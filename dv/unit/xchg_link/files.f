rtl/lint_waivers.vlt
rtl/tt_pkg.sv
rtl/common/tt_fifo.sv
rtl/tt_projection.sv
rtl/tt_link_input.sv
rtl/tt_xchg_out.sv
dv/model/tt_model_pkg.sv
dv/model/tt_xchg_model_pkg.sv
