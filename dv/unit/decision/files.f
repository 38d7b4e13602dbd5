rtl/lint_waivers.vlt
dv/unit/decision/waivers.vlt
rtl/tt_pkg.sv
rtl/tt_decision_popcount.sv
rtl/tt_decision.sv
dv/unit/decision/tb_decision.sv
