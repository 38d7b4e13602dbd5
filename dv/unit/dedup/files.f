rtl/tt_pkg.sv
rtl/tt_dedup.sv
dv/unit/dedup/tb_dedup.sv
