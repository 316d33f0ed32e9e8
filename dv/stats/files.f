rtl/hbl_pkg.sv
rtl/hbl_ds_stats.sv
dv/stats/tb_ds_stats.sv
