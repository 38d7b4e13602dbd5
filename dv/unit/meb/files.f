rtl/tt_pkg.sv
-f rtl/common/macros/models.f
rtl/common/tt_fifo.sv
rtl/common/tt_ram_row_select.sv
rtl/common/tt_ram_sp.sv
rtl/common/tt_axis_slice.sv
rtl/tt_meb.sv
rtl/tt_meb_seg_ring.sv
