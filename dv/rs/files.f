rtl/hbl_pkg.sv
rtl/hbl_gf_pkg.sv
rtl/hbl_ram_1r1w.sv
dv/models/fakeregfile_128x64.sv
rtl/hbl_gf_inv_rom.sv
rtl/hbl_rs_syndrome.sv
rtl/hbl_rs_keq.sv
rtl/hbl_rs_syndrome_keq.sv
rtl/hbl_rs_correct.sv
rtl/hbl_rs_decoder.sv
dv/rs/tb_rs_decoder.sv
