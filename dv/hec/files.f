rtl/hbl_pkg.sv
rtl/hbl_hec_decoder.sv
dv/hec/tb_hec_decoder.sv
