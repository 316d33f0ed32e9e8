rtl/hbl_pkg.sv
rtl/hbl_us_counters.sv
dv/us_counters/tb_us_counters.sv
