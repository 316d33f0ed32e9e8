rtl/hbl_pkg.sv
rtl/hbl_xgtc_pkg.sv
rtl/hbl_xgtc_us_framer_pkg.sv
rtl/hbl_xgem_rx_delineate.sv
dv/formal/fv_xgtc_delineate.sv
dv/formal/tb_fv_xgtc_delineate.sv
