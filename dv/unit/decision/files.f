rtl/lint_waivers.vlt
dv/unit/decision/waivers.vlt
rtl/tt_pkg.sv
rtl/common/tt_ram_row_select.sv
rtl/common/tt_ram_1r1w.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/tt_decision_popcount.sv
rtl/tt_decision_records.sv
rtl/tt_decision.sv
dv/unit/decision/tb_decision.sv
