`verilator_config

lint_off -rule UNUSEDPARAM -file "*/tt_pkg.sv"  // a unit uses only part of the shared package
lint_off -rule UNUSEDSIGNAL -file "*/tt_pkg.sv"  // and only part of the bits its helper functions take
lint_off -rule BLKSEQ -file "*/tb_decision.sv"  // monitors count with blocking increments
lint_off -rule PROCASSINIT -file "*/tb_decision.sv"  // counters start at zero in their declaration
lint_off -rule UNUSEDSIGNAL -file "*/tb_decision.sv"  // model functions take whole records and requests
