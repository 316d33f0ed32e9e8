// packages
hbl_xgtc_pkg.sv
hbl_xgtc_regs_pkg.sv
hbl_xgtc_us_framer_pkg.sv

// downstream
hbl_xgtc_ds_parse.sv
hbl_xgtc_ploam_rx.sv
hbl_xgem_rx_delineate.sv
hbl_aes128_sbox.sv
hbl_aes128_key_step.sv
hbl_aes128_round.sv
hbl_aes128.sv
hbl_xgem_rx.sv
hbl_xgem_decrypt.sv

// upstream
hbl_xgtc_bwmap_fifo.sv
hbl_xgtc_bwmap_grant.sv
hbl_xgtc_bwmap.sv
hbl_xgem_tx.sv
hbl_xgtc_ploam_tx.sv
hbl_xgtc_us_framer.sv

// registers, on the PHY's APB slave and crossing
hbl_xgtc_regs_tables.sv
hbl_xgtc_regs_keys.sv
hbl_xgtc_regs_counters.sv
hbl_xgtc_regs_line.sv
hbl_xgtc_regs.sv

// top
hbl_xgtc.sv
