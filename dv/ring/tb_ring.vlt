`verilator_config

lint_off -rule BLKSEQ -file "dv/ring/*"  // the monitor reads pre-edge values and updates its own state in order
