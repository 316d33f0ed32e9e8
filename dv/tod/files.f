rtl/hbl_pkg.sv
rtl/hbl_carry_select_adder.sv
rtl/hbl_tod.sv
dv/tod/tb_tod.sv
