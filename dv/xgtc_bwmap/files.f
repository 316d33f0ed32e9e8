rtl/hbl_pkg.sv
rtl/hbl_xgtc_pkg.sv
rtl/hbl_hec_decoder.sv
rtl/hbl_ram_1r1w.sv
dv/models/fakeregfile_128x64.sv
rtl/hbl_xgtc_bwmap_fifo.sv
rtl/hbl_xgtc_bwmap_grant.sv
rtl/hbl_xgtc_bwmap.sv
dv/xgtc_bwmap/tb_xgtc_bwmap.sv
