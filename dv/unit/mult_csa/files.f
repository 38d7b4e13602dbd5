rtl/tt_mult_csa.sv
