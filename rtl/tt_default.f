rtl/tt_pkg.sv
rtl/common/tt_reset_sync.sv
rtl/common/tt_fifo.sv
rtl/common/tt_ram_row_select.sv
rtl/common/tt_ram_sp.sv
rtl/common/tt_ram_1r1w.sv
rtl/common/tt_axis_slice.sv
rtl/tt_cfg.sv
rtl/tt_event_seq.sv
rtl/tt_projection.sv
rtl/tt_link_input.sv
rtl/tt_zsel.sv
rtl/tt_finder_lane.sv
rtl/tt_finder.sv
rtl/tt_dedup_alloc.sv
rtl/tt_dedup.sv
rtl/tt_mult_csa.sv
rtl/tt_fit_tables.sv
rtl/tt_fit.sv
rtl/tt_decision_popcount.sv
rtl/tt_decision_records.sv
rtl/tt_decision.sv
rtl/tt_outfmt.sv
rtl/tt_meb_seg_ring.sv
rtl/tt_meb.sv
rtl/tt_xchg_out.sv
rtl/tt_xchg_in.sv
rtl/tt_top.sv
