`verilator_config

lint_off -rule UNUSEDSIGNAL -file "dv/*"  // class members are read through handles, which the lint does not follow
lint_off -rule UNUSEDPARAM -file "dv/model/*"  // the register map is listed whole
lint_off -rule WIDTHEXPAND -file "dv/*"  // model arithmetic is done in 64-bit integers on purpose
lint_off -rule VARHIDDEN -file "dv/*"  // constructor arguments carry the names of the members they set
lint_off -rule DECLFILENAME -file "dv/*"  // each package holds several classes
lint_off -rule BLKSEQ -file "dv/tb/*"  // the monitor reads pre-edge values and updates its own state in order
lint_off -rule SYNCASYNCNET -file "dv/tb/*"  // the monitor samples the reset pin to follow the reset state
lint_off -rule IMPURE -file "dv/tb/tb_tests.svh"  // the tests are not inlined (no_inline_task) and drive the testbench's variables
