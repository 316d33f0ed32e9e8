rtl/hbl_pkg.sv
rtl/hbl_gf_pkg.sv
rtl/hbl_ram_1r1w.sv
rtl/hbl_scrambler_lfsr.sv
rtl/hbl_rs_encoder.sv
rtl/hbl_us_payload.sv
rtl/hbl_us_burst_gen.sv
rtl/hbl_us_tx_output.sv
rtl/hbl_us_burst_builder.sv
dv/models/fakeregfile_128x64.sv
dv/us_builder/tb_us_burst_builder.sv
