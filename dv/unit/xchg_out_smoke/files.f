rtl/lint_waivers.vlt
rtl/tt_pkg.sv
rtl/common/tt_fifo.sv
rtl/tt_xchg_out.sv
