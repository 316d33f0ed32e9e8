rtl/hbl_pkg.sv
rtl/hbl_scrambler_lfsr.sv
dv/scrambler/tb_scrambler_lfsr.sv
