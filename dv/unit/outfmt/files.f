rtl/lint_waivers.vlt
dv/unit/outfmt/waivers.vlt
rtl/tt_pkg.sv
rtl/common/tt_fifo.sv
rtl/common/tt_ram_row_select.sv
rtl/common/tt_ram_1r1w.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/tt_axis_slice.sv
rtl/tt_outfmt.sv
dv/unit/outfmt/tb_outfmt.sv
