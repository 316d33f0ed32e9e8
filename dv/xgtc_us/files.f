rtl/hbl_pkg.sv
rtl/hbl_xgtc_pkg.sv
rtl/hbl_xgtc_us_framer_pkg.sv
rtl/hbl_ram_1r1w.sv
dv/models/fakeregfile_128x64.sv
rtl/hbl_xgem_tx.sv
rtl/hbl_xgtc_ploam_tx.sv
rtl/hbl_xgtc_us_framer.sv
dv/xgtc_us/tb_xgtc_us.sv
