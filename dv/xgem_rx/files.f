rtl/hbl_pkg.sv
rtl/hbl_xgtc_pkg.sv
rtl/hbl_hec_decoder.sv
rtl/hbl_xgem_rx_delineate.sv
rtl/hbl_xgem_rx.sv
dv/xgem_rx/tb_xgem_rx.sv
