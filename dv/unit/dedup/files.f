rtl/tt_pkg.sv
dv/unit/tb_stream_pkg.sv
rtl/tt_dedup_alloc.sv
rtl/tt_dedup.sv
