rtl/lint_waivers.vlt
rtl/tt_pkg.sv
dv/unit/tb_stream_pkg.sv
rtl/common/tt_fifo.sv
rtl/tt_finder_lane.sv
rtl/tt_finder.sv
dv/unit/finder/tb_finder_env.sv
dv/unit/finder/tb_finder.sv
