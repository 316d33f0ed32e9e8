rtl/hbl_pkg.sv
rtl/hbl_xgtc_pkg.sv
rtl/hbl_xgtc_us_framer_pkg.sv
rtl/hbl_ram_1r1w.sv
rtl/hbl_hec_decoder.sv
rtl/hbl_xgtc_bwmap_fifo.sv
rtl/hbl_xgtc_bwmap_grant.sv
rtl/hbl_xgtc_bwmap.sv
rtl/hbl_xgtc_ploam_tx.sv
rtl/hbl_xgem_tx.sv
rtl/hbl_xgtc_us_framer.sv
dv/formal/fv_xgtc_lists.sv
dv/formal/tb_fv_xgtc_lists.sv
