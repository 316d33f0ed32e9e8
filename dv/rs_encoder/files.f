rtl/hbl_pkg.sv
rtl/hbl_gf_pkg.sv
rtl/hbl_rs_encoder.sv
dv/rs_encoder/tb_rs_encoder.sv
