rtl/common/macros/tt_sram_model.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram_256x64.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeram_256x128.sv
rtl/common/macros/fakeregfile_128x64.sv
