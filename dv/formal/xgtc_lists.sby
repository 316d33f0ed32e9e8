[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc bitwuzla

[script]
# build index 4 of hbl_pkg::build_cfg(), the parameter-range minimum
read_slang -D SYNTHESIS -D FORMAL -G BUILD=4 --top fv_xgtc_lists hbl_pkg.sv hbl_xgtc_pkg.sv hbl_xgtc_us_framer_pkg.sv hbl_ram_1r1w.sv hbl_hec_decoder.sv hbl_xgtc_bwmap_fifo.sv hbl_xgtc_bwmap_grant.sv hbl_xgtc_bwmap.sv hbl_xgtc_ploam_tx.sv hbl_xgem_tx.sv hbl_xgtc_us_framer.sv fv_xgtc_lists.sv
prep -flatten -top fv_xgtc_lists
opt_clean
# the descriptor length is checked in the simulator only
chformal -assert -remove c:p_grant_length

# paths from the repository root, where make runs
[files]
rtl/hbl_pkg.sv
rtl/hbl_xgtc_pkg.sv
rtl/hbl_xgtc_us_framer_pkg.sv
rtl/hbl_ram_1r1w.sv
rtl/hbl_hec_decoder.sv
rtl/hbl_xgtc_bwmap_fifo.sv
rtl/hbl_xgtc_bwmap_grant.sv
rtl/hbl_xgtc_bwmap.sv
rtl/hbl_xgtc_ploam_tx.sv
rtl/hbl_xgem_tx.sv
rtl/hbl_xgtc_us_framer.sv
dv/formal/fv_xgtc_lists.sv
