rtl/hbl_pkg.sv
rtl/hbl_xgtc_pkg.sv
rtl/hbl_hec_decoder.sv
rtl/hbl_ram_1r1w.sv
dv/models/fakeregfile_128x64.sv
rtl/hbl_xgtc_ds_parse.sv
rtl/hbl_xgtc_ploam_rx.sv
dv/xgtc_parse/tb_xgtc_parse.sv
