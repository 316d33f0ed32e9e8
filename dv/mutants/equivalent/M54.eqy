# the unrolled run starts from all zeros or all ones, but every bit of it is
# written again from the state or the recurrence before it is read
[gold]
read_slang -DSYNTHESIS GOLD/hbl_pkg.sv GOLD/hbl_scrambler_lfsr.sv WRAP/eq_scrambler_lfsr.sv --top eq_scrambler_lfsr
prep -top eq_scrambler_lfsr

[gate]
read_slang -DSYNTHESIS GATE/hbl_pkg.sv GATE/hbl_scrambler_lfsr.sv WRAP/eq_scrambler_lfsr.sv --top eq_scrambler_lfsr
prep -top eq_scrambler_lfsr

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla

# one partition, so that the proof runs once rather than once a bit
[partition *]
merge *
