# the descriptor is cleared before its fields are written, and the fields
# cover all of its bits, so the value it is cleared to is never seen; each
# partition is proved by the SAT solver, which takes undefined values as free
[gold]
read_slang -DSYNTHESIS GOLD/hbl_pkg.sv GOLD/hbl_xgtc_pkg.sv GOLD/hbl_ram_1r1w.sv GOLD/hbl_xgtc_bwmap_fifo.sv GOLD/hbl_xgtc_bwmap_grant.sv WRAP/eq_xgtc_bwmap_grant_xgpon_w32.sv --top eq_xgtc_bwmap_grant_xgpon_w32
prep -top eq_xgtc_bwmap_grant_xgpon_w32

[gate]
read_slang -DSYNTHESIS GATE/hbl_pkg.sv GATE/hbl_xgtc_pkg.sv GATE/hbl_ram_1r1w.sv GATE/hbl_xgtc_bwmap_fifo.sv GATE/hbl_xgtc_bwmap_grant.sv WRAP/eq_xgtc_bwmap_grant_xgpon_w32.sv --top eq_xgtc_bwmap_grant_xgpon_w32
prep -top eq_xgtc_bwmap_grant_xgpon_w32

[strategy sat]
use sat
depth 2
