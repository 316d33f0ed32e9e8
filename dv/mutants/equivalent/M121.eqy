# The mutated BIP sum also takes the bundle word just past the packer's
# count. That word is zero in every bundle that is taken: the header and
# trailer bundles hold one word, a PLOAM bundle is full, and the XGEM
# transmitter's output register holds zeros past its count whenever it is
# valid. That register, the logic that loads it and the packer's view of it
# are left unmatched, so that one partition holds the invariant, which PDR
# proves. The PLOAM transmit FIFO and the byte RAM, unchanged on both sides,
# are read as black boxes.
[gold]
read_slang -DSYNTHESIS --blackboxed-module hbl_xgtc_ploam_tx --blackboxed-module hbl_ram_1r1w GOLD/hbl_pkg.sv GOLD/hbl_xgtc_pkg.sv GOLD/hbl_xgtc_us_framer_pkg.sv WRAP/../../models/fakeregfile_128x64.sv GOLD/hbl_ram_1r1w.sv GOLD/hbl_xgem_tx.sv GOLD/hbl_xgtc_ploam_tx.sv GOLD/hbl_xgtc_us_framer.sv WRAP/eq_xgtc_us_framer_xgspon_w32.sv --top eq_xgtc_us_framer_xgspon_w32
prep -top eq_xgtc_us_framer_xgspon_w32

[gate]
read_slang -DSYNTHESIS --blackboxed-module hbl_xgtc_ploam_tx --blackboxed-module hbl_ram_1r1w GATE/hbl_pkg.sv GATE/hbl_xgtc_pkg.sv GATE/hbl_xgtc_us_framer_pkg.sv WRAP/../../models/fakeregfile_128x64.sv GATE/hbl_ram_1r1w.sv GATE/hbl_xgem_tx.sv GATE/hbl_xgtc_ploam_tx.sv GATE/hbl_xgtc_us_framer.sv WRAP/eq_xgtc_us_framer_xgspon_w32.sv --top eq_xgtc_us_framer_xgspon_w32
prep -top eq_xgtc_us_framer_xgspon_w32

[match eq_xgtc_us_framer_xgspon_w32]
gold-nomatch u_framer.u_xgem_tx.out_words*
gate-nomatch u_framer.u_xgem_tx.out_words*
gold-nomatch u_framer.u_xgem_tx.out_count*
gate-nomatch u_framer.u_xgem_tx.out_count*
gold-nomatch u_framer.u_xgem_tx.out_valid*
gate-nomatch u_framer.u_xgem_tx.out_valid*
gold-nomatch u_framer.u_xgem_tx.words_d*
gate-nomatch u_framer.u_xgem_tx.words_d*
gold-nomatch u_framer.u_xgem_tx.count_d*
gate-nomatch u_framer.u_xgem_tx.count_d*
gold-nomatch u_framer.u_xgem_tx.emit*
gate-nomatch u_framer.u_xgem_tx.emit*
gold-nomatch u_framer.u_xgem_tx.close*
gate-nomatch u_framer.u_xgem_tx.close*
gold-nomatch u_framer.u_xgem_tx.payload_count*
gate-nomatch u_framer.u_xgem_tx.payload_count*
gold-nomatch u_framer.u_xgem_tx.with_header*
gate-nomatch u_framer.u_xgem_tx.with_header*
gold-nomatch u_framer.u_xgem_tx.payload_zero*
gate-nomatch u_framer.u_xgem_tx.payload_zero*
gold-nomatch u_framer.u_xgem_tx.pending_pop*
gate-nomatch u_framer.u_xgem_tx.pending_pop*
gold-nomatch u_framer.xgem_out_words*
gate-nomatch u_framer.xgem_out_words*
gold-nomatch u_framer.xgem_out_count*
gate-nomatch u_framer.xgem_out_count*
gold-nomatch u_framer.xgem_out_valid*
gate-nomatch u_framer.xgem_out_valid*
gold-nomatch u_framer.pack_words*
gate-nomatch u_framer.pack_words*
gold-nomatch u_framer.pack_count*
gate-nomatch u_framer.pack_count*
gold-nomatch u_framer.pack_valid*
gate-nomatch u_framer.pack_valid*
gold-nomatch u_framer.pack_fire*
gate-nomatch u_framer.pack_fire*
gold-nomatch u_framer.bip_words*
gate-nomatch u_framer.bip_words*

# each partition goes to one solver process first, for at most 20 s, and
# PDR takes the ones that it leaves
[strategy sat]
use sat
depth 2
timeout 20

[strategy pdr]
use sby
engine abc pdr
