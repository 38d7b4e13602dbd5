`verilator_config

lint_off -rule BLKSEQ -file "*dv/unit/xchg_in/smoke/*"  // the monitor tallies in order within its clock edge
lint_off -rule PROCASSINIT -file "*dv/unit/xchg_in/smoke/*"  // tallies start at zero and count up
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/xchg_in/smoke/*"  // the test reads one store port and a few counters
