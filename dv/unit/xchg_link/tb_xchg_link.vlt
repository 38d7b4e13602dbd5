`verilator_config

lint_off -rule UNUSEDSIGNAL -file "dv/*"  // class members are read through handles, which the lint does not follow
lint_off -rule UNUSEDPARAM -file "dv/model/*"  // the register map is listed whole
lint_off -rule WIDTHEXPAND -file "dv/*"  // model arithmetic is done in 64-bit integers on purpose
lint_off -rule VARHIDDEN -file "dv/*"  // constructor arguments carry the names of the members they set
lint_off -rule DECLFILENAME -file "dv/*"  // each package holds several classes
lint_off -rule UNUSEDPARAM -file "*rtl/tt_pkg.sv"  // the package serves every unit, this bench elaborates one of them
lint_off -rule UNUSEDSIGNAL -file "*rtl/tt_pkg.sv"  // helper functions read only the build fields they need
