rtl/lint_waivers.vlt
rtl/tt_pkg.sv
dv/unit/tb_stream_pkg.sv
rtl/tt_zsel.sv
dv/unit/zsel/tb_zsel_env.sv
dv/unit/zsel/tb_zsel.sv
