rtl/common/tt_fifo.sv
rtl/common/tt_ram_row_select.sv
rtl/common/tt_ram_sp.sv
rtl/common/tt_axis_slice.sv
rtl/common/tt_reset_sync.sv
-f rtl/common/macros/models.f
