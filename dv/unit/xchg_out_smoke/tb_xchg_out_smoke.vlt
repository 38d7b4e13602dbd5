`verilator_config

lint_off -rule UNUSEDPARAM -file "*rtl/tt_pkg.sv"  // the package serves every unit, this bench elaborates one of them
lint_off -rule UNUSEDSIGNAL -file "*rtl/tt_pkg.sv"  // helper functions read only the build fields they need
lint_off -rule UNUSEDSIGNAL -file "*/tb_xchg_out_smoke.sv"  // beat helpers take whole integers
