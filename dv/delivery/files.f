rtl/hbl_pkg.sv
rtl/hbl_ds_delivery.sv
rtl/hbl_ds_stats.sv
dv/delivery/tb_ds_delivery.sv
