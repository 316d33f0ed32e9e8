rtl/hbl_pkg.sv
rtl/hbl_hec_decoder.sv
rtl/hbl_scrambler_lfsr.sv
rtl/hbl_descrambler.sv
rtl/hbl_psbd_decoder.sv
dv/psbd/tb_psbd_chain.sv
