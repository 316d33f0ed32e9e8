rtl/hbl_pkg.sv
rtl/hbl_xgtc_pkg.sv
dv/formal/fv_aes128_pass.sv
rtl/hbl_xgem_decrypt.sv
dv/formal/fv_xgem_decrypt.sv
dv/formal/tb_fv_xgem_decrypt.sv
