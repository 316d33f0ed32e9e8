rtl/hbl_pkg.sv
rtl/hbl_xgtc_pkg.sv
rtl/hbl_aes128_sbox.sv
rtl/hbl_aes128_key_step.sv
rtl/hbl_aes128_round.sv
rtl/hbl_aes128.sv
dv/aes/tb_aes128.sv
