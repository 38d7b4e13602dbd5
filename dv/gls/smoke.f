+incdir+.
+incdir+../tb
../model/tt_model_pkg.sv
../model/tt_xchg_model_pkg.sv
../model/tt_track_xchg_model_pkg.sv
../tb/tt_tb_pkg.sv
../tb/tt_tb_ring_pkg.sv
../tb/tb_top.sv
