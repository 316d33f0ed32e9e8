# the mutated half-word fold sums the same products in reverse order
[gold]
read_slang -DSYNTHESIS GOLD/hbl_pkg.sv GOLD/hbl_gf_pkg.sv GOLD/hbl_rs_encoder.sv WRAP/eq_rs_encoder_w64.sv --top eq_rs_encoder_w64
prep -top eq_rs_encoder_w64

[gate]
read_slang -DSYNTHESIS GATE/hbl_pkg.sv GATE/hbl_gf_pkg.sv GATE/hbl_rs_encoder.sv WRAP/eq_rs_encoder_w64.sv --top eq_rs_encoder_w64
prep -top eq_rs_encoder_w64

# each of the few hundred small partitions is tried first in one solver
# process rather than in a full sby run, and sby takes any that it leaves
[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
