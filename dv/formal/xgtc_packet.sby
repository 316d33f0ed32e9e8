[options]
mode bmc
depth 15
timeout 600

[engines]
smtbmc bitwuzla

[script]
# build index 4 of hbl_pkg::build_cfg(), the parameter-range minimum
read_slang -D SYNTHESIS -D FORMAL -G BUILD=4 --top fv_xgtc_packet hbl_pkg.sv hbl_xgtc_pkg.sv hbl_xgtc_us_framer_pkg.sv hbl_xgtc_ploam_tx.sv hbl_xgem_tx.sv hbl_xgtc_us_framer.sv fv_xgtc_packet.sv
prep -flatten -top fv_xgtc_packet
opt_clean

# paths from the repository root, where make runs
[files]
rtl/hbl_pkg.sv
rtl/hbl_xgtc_pkg.sv
rtl/hbl_xgtc_us_framer_pkg.sv
rtl/hbl_xgtc_ploam_tx.sv
rtl/hbl_xgem_tx.sv
rtl/hbl_xgtc_us_framer.sv
dv/formal/fv_xgtc_packet.sv
