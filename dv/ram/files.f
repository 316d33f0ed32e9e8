dv/models/fakeregfile_128x64.sv
rtl/hbl_ram_1r1w.sv
dv/ram/tb_ram_1r1w.sv
