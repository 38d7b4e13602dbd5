`verilator_config

lint_off -rule UNUSEDSIGNAL -file "*dv/unit/dedup/*" -match "Bits of function variable are not used*"  // model helpers take whole candidates
