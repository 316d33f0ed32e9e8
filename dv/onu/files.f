rtl/hbl_pkg.sv
rtl/hbl_gf_pkg.sv
rtl/hbl_regs_pkg.sv
rtl/hbl_sync.sv
rtl/hbl_reset_sync.sv
rtl/hbl_ram_1r1w.sv
rtl/hbl_aligner.sv
rtl/hbl_frame_sync.sv
rtl/hbl_hec_decoder.sv
rtl/hbl_psbd_decoder.sv
rtl/hbl_scrambler_lfsr.sv
rtl/hbl_descrambler.sv
rtl/hbl_gf_inv_rom.sv
rtl/hbl_rs_syndrome.sv
rtl/hbl_rs_keq.sv
rtl/hbl_rs_syndrome_keq.sv
rtl/hbl_rs_correct.sv
rtl/hbl_rs_decoder.sv
rtl/hbl_rs_encoder.sv
rtl/hbl_ds_delivery.sv
rtl/hbl_ds_stats.sv
rtl/hbl_carry_select_adder.sv
rtl/hbl_tod.sv
rtl/hbl_us_timebase.sv
rtl/hbl_us_frame_table.sv
rtl/hbl_us_counters.sv
rtl/hbl_us_responses.sv
rtl/hbl_us_grant_check.sv
rtl/hbl_us_grant_sched.sv
rtl/hbl_us_payload.sv
rtl/hbl_us_burst_gen.sv
rtl/hbl_us_tx_output.sv
rtl/hbl_us_burst_builder.sv
rtl/hbl_regs_apb.sv
rtl/hbl_regs_cdc_line.sv
rtl/hbl_regs_irq.sv
rtl/hbl_regs_profiles.sv
rtl/hbl_regs_line.sv
rtl/hbl_regs.sv
rtl/hbl_onu_phy.sv
rtl/hbl_xgtc_pkg.sv
rtl/hbl_xgtc_regs_pkg.sv
rtl/hbl_xgtc_us_framer_pkg.sv
rtl/hbl_xgtc_ds_parse.sv
rtl/hbl_xgtc_ploam_rx.sv
rtl/hbl_xgem_rx_delineate.sv
rtl/hbl_aes128_sbox.sv
rtl/hbl_aes128_key_step.sv
rtl/hbl_aes128_round.sv
rtl/hbl_aes128.sv
rtl/hbl_xgem_rx.sv
rtl/hbl_xgem_decrypt.sv
rtl/hbl_xgtc_bwmap_fifo.sv
rtl/hbl_xgtc_bwmap_grant.sv
rtl/hbl_xgtc_bwmap.sv
rtl/hbl_xgem_tx.sv
rtl/hbl_xgtc_ploam_tx.sv
rtl/hbl_xgtc_us_framer.sv
rtl/hbl_xgtc_regs_tables.sv
rtl/hbl_xgtc_regs_keys.sv
rtl/hbl_xgtc_regs_counters.sv
rtl/hbl_xgtc_regs_line.sv
rtl/hbl_xgtc_regs.sv
rtl/hbl_xgtc.sv
rtl/hbl_onu.sv
dv/models/fakeregfile_128x64.sv
// the port header, listed so that a change to it rebuilds the harness
syn/hbl_onu_ports.svh
dv/onu/tb_onu.sv
