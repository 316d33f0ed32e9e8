[tasks]
bmc
shape stage
port stage
packer stage
build stage
out stage
produced stage
closed stage
length stage

[options]
stage: mode prove
stage: depth 2
length: depth 1
closed: depth 1
bmc: mode bmc
bmc: depth 15
timeout 300

[engines]
smtbmc bitwuzla

[script]
# build index 4 of hbl_pkg::build_cfg(), the parameter-range minimum
read_slang -D SYNTHESIS -D FORMAL -G BUILD=4 --top fv_xgtc_packet hbl_pkg.sv hbl_xgtc_pkg.sv hbl_xgtc_us_framer_pkg.sv hbl_ram_1r1w.sv hbl_xgtc_ploam_tx.sv hbl_xgem_tx.sv hbl_xgtc_us_framer.sv fv_xgtc_packet.sv
prep -flatten -top fv_xgtc_packet
opt_clean
# The bmc task checks the properties alone to a depth of 15 cycles. The
# shape task proves the helpers that follow the watched burst through the
# stages, and each stage task proves the word count of one stage, taking the
# shape as assumptions. The closed task takes only the request window's
# helpers. The length task takes all of them to prove packet_length; it
# waits on closed, which gives no answer in time, so neither runs in make
# formal (see the README). packet_not_long is left out of the stage tasks,
# because their counts are held modulo 2^22.
bmc: chformal -assert -remove c:h_*
stage: chformal -assert -remove c:p_packet_not_long
select -set stages c:h_stage_* c:p_packet_length
select -set properties c:p_packet_length
select -set window c:h_owned_push c:h_owned_pop c:h_watch_idle
shape: chformal -assert -remove @stages
port: chformal -assert -remove @stages c:h_stage_port %d
port: chformal -assert -assert2assume c:* @stages %d
packer: chformal -assert -remove @stages c:h_stage_packer %d
packer: chformal -assert -assert2assume c:* @stages %d
build: chformal -assert -remove @stages c:h_stage_build %d
build: chformal -assert -assert2assume c:* @stages %d
out: chformal -assert -remove @stages c:h_stage_out %d
out: chformal -assert -assert2assume c:* @stages %d
produced: chformal -assert -remove @stages c:h_stage_produced %d
produced: chformal -assert -assert2assume c:* @stages %d
closed: chformal -assert -remove c:* c:h_stage_closed @window %u %d
closed: chformal -assert -assert2assume @window
length: chformal -assert -assert2assume c:* @properties %d

# paths from the repository root, where make runs
[files]
rtl/hbl_pkg.sv
rtl/hbl_xgtc_pkg.sv
rtl/hbl_xgtc_us_framer_pkg.sv
rtl/hbl_ram_1r1w.sv
rtl/hbl_xgtc_ploam_tx.sv
rtl/hbl_xgem_tx.sv
rtl/hbl_xgtc_us_framer.sv
dv/formal/fv_xgtc_packet.sv
