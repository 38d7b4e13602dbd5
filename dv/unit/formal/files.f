rtl/tt_pkg.sv
-f rtl/common/macros/models.f
rtl/common/tt_fifo.sv
rtl/common/tt_ram_row_select.sv
rtl/common/tt_ram_sp.sv
rtl/common/tt_axis_slice.sv
rtl/tt_cfg.sv
rtl/tt_event_seq.sv
rtl/tt_projection.sv
rtl/tt_link_input.sv
rtl/tt_meb_seg_ring.sv
rtl/tt_meb.sv
rtl/tt_dedup_alloc.sv
rtl/tt_dedup.sv
rtl/tt_mult_csa.sv
rtl/tt_xchg_in.sv
formal/tt_fifo_formal.sv
formal/tt_axis_slice_formal.sv
formal/tt_meb_formal.sv
formal/tt_cfg_formal.sv
formal/tt_event_seq_formal.sv
formal/tt_link_input_formal.sv
formal/tt_dedup_formal.sv
formal/tt_dedup_alloc_formal.sv
formal/tt_xchg_in_formal.sv
