rtl/hbl_pkg.sv
rtl/hbl_xgtc_pkg.sv
rtl/hbl_xgtc_us_framer_pkg.sv
rtl/hbl_ram_1r1w.sv
dv/models/fakeregfile_128x64.sv
rtl/hbl_xgtc_ploam_tx.sv
rtl/hbl_xgem_tx.sv
rtl/hbl_xgtc_us_framer.sv
dv/formal/fv_xgtc_packet.sv
dv/formal/tb_fv_xgtc_packet.sv
