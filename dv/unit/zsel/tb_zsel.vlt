`verilator_config

lint_off -rule UNUSEDSIGNAL -file "*dv/unit/zsel/*" -match "Bits of function variable are not used*"  // model helpers take whole entries and loop indices
