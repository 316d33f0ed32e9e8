rtl/hbl_pkg.sv
rtl/hbl_frame_sync.sv
dv/formal/fv_frame_sync.sv
dv/formal/tb_fv_frame_sync.sv
