rtl/hbl_pkg.sv
rtl/hbl_sync.sv
rtl/hbl_aligner.sv
rtl/hbl_frame_sync.sv
dv/sync/tb_sync.sv
