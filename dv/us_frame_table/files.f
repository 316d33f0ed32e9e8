rtl/hbl_pkg.sv
rtl/hbl_us_frame_table.sv
dv/us_frame_table/tb_us_frame_table.sv
