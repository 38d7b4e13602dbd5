`verilator_config

lint_off -rule SYNCASYNCNET -file "*" -match "*: '*rst*'"  // disable iff in the assertions samples the asynchronous resets on the clock
lint_off -rule SYNCASYNCNET -file "*/tt_reset_sync.sv"  // the synchronizer chain drives an asynchronous reset by design
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"  // shared constants, not every module or build uses each of them
lint_off -rule UNUSEDSIGNAL -file "*_pkg.sv" -match "Bits of function variable are not used*"  // helpers take a whole struct and read some fields
