# phase_next only feeds the compare with R - 1 = 3, which both versions meet
# exactly when no strobe comes and phase_q is 2; they differ only at phase_q
# 0 and 7, where neither gives 3
[gold]
read_slang -DSYNTHESIS GOLD/hbl_pkg.sv GOLD/hbl_us_tx_output.sv WRAP/eq_us_tx_output_xgpon_w32.sv --top eq_us_tx_output_xgpon_w32
prep -top eq_us_tx_output_xgpon_w32

[gate]
read_slang -DSYNTHESIS GATE/hbl_pkg.sv GATE/hbl_us_tx_output.sv WRAP/eq_us_tx_output_xgpon_w32.sv --top eq_us_tx_output_xgpon_w32
prep -top eq_us_tx_output_xgpon_w32

# the mutated net itself differs, so it is no match point; the outputs are
[match *]
gold-nomatch *phase_next*
gate-nomatch *phase_next*

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla

# one partition, so that the proof runs once rather than once a bit
[partition *]
merge *
