`verilator_config

lint_off -rule BLKSEQ -file "dv/xlat/*"  // the monitor reads pre-edge values and updates its own state in order
