Test plan
=========

Expected values come from the C++ transaction-level model in ``dv/model/``,
written from ``doc/interface.rst``, or from an independent implementation
(reedsolo for the RS code, galois for BCH(63,51), NumPy for the keystream and
the Python package cryptography for AES-128).
The model itself is checked against all four by ``model_checks``, whose
self-test also checks that the SerDes model's line reset returns it to the
word boundary of no slip. The
top-level tests drive ``hbl_onu_phy`` through the C++ harness in ``dv/top/``,
under Verilator and under the simulator, from a random initial state with
assertions on. The RS decoder, the HEC decoder, the scrambler, the
synchronizer, the PSBd chain, delivery and the register block also have unit
testbenches. Every test is listed in ``dv/tests.list``. ``make test`` runs
all of them under Verilator, and the unit testbenches with the top-level
tests named in ``dv/tests_sim.list`` under the simulator; ``make test-all``
runs every test under both.

Invariants
----------

Every top-level downstream test checks these on every beat:

* every delivered codeword equals the transmitted one, or is flagged
  uncorrectable and equals the received one, or (rarely, with more than 16
  errors) equals another codeword that the model's decoder also finds;
* every frame word is delivered at most once and in order, and every
  delivered frame starts with ``sof`` and ends with ``m_axis_tlast``;
* the latency from a codeword's first line bit to its first beat is the same
  for every codeword of a run;
* ``rx_slip`` pulses only in compatibility mode and at least 32 cycles apart.

Downstream cover points
-----------------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - lock at every bit offset 0 to W-1, internal and compatibility mode,
       sync at the second PSync
     - ``ds_lock_offsets_*``, ``sync_w32``, ``sync_w64``
   * - PSync distance 0 to 4, exactly the distance accepted, one more refused
     - ``ds_psync_distance``, ``ds_psync_distance_w32``
   * - three decoys per frame, lock at the second true PSync
     - ``ds_decoys_xgpon_w32``, ``ds_decoys_xgpon_w64``, ``ds_decoys_xgspon_w32``,
       ``ds_decoys_xgspon_w64``
   * - higher decoy density over 200 frames, no false lock
     - ``ds_decoys_dense``, ``ds_decoys_dense_w32``,
       ``ds_decoys_dense_xgpon_w64``, ``ds_decoys_dense_xgspon_w32``
   * - loss of frame after ``loss_count`` missing PSyncs, loss of signal from
       ``rx_sd`` and from a transition-free run, relock
     - ``ds_lof_los``, ``ds_lof_los_w32``
   * - SFC and PON-ID with 0 to 3 flipped bits, SFC wraparound and jump, no
       jump after a discarded frame (DR-6), a backward jump
     - ``ds_psbd``, ``ds_sfc_backward``, ``hec``, ``psbd_w32``, ``psbd_w64``
   * - 16 symbol errors in every codeword of 20 frames, delivered complete
     - ``ds_throughput_*``
   * - 17 to 32 errors, flagged and unaltered, counters through snapshots
     - ``ds_uncorrectable``, ``rs_w32``, ``rs_w64``
   * - syndromes made by 32 and by 17 errors that a root count alone passes
       (SR-5)
     - ``rs_w32``, ``rs_w64``
   * - signal loss at every word of a codeword, truncation (DR-3)
     - ``ds_truncation*``, ``delivery_w32``, ``delivery_w64``
   * - keystream against NumPy for several seeds and reseeds
     - ``scrambler_w32``, ``scrambler_w64``
   * - bit-slip mode at every slip latency from 1 to 16, losses while
       slipping, decoys in bit-slip mode
     - ``probe_sync_compat_slips``, ``probe_sync_compat_decoy``
   * - loss of signal and one-cycle signal-detect glitches at the PSync,
       the PSBd, codeword 0 and codeword 626, transition-free runs of
       exactly the programmed length and one less
     - ``probe_sync_los_edges``, ``probe_sync_flat_runs``,
       ``probe_back_loss_edges``
   * - confirm counts 0 to 7 and loss counts 0 to 15, settings held in sync
       and taken in the word where sync is lost
     - ``probe_sync_counts``, ``probe_sync_ctrl_held``,
       ``probe_sync_lof_relock``
   * - SFC jump after the wrap, PON-ID change with a failing HEC, discarded
       confirming frame
     - ``probe_sync_sfc_edges``
   * - bit-error intervals of 1 to 3 frames landing exactly on the set and
       clear thresholds, interval changes while running
     - ``probe_back_ber_int1``, ``probe_back_ber_int2``,
       ``probe_back_ber_int3_w32``, ``probe_back_interval_change``
   * - random bit errors and bursts of random bits from the deserializer,
       losses of signal of each kind at random words, internal and
       compatibility mode, every beat, counter and flag against the model
     - ``ds_line_errors_*`` (four builds)
   * - loss of signal in sync from each word that carries a bit of an
       expected PSync and from the word after it, PSync counter and events
     - ``ds_los_at_psync``, ``ds_los_at_psync_w32``, ``sync_w32``, ``sync_w64``

Register and reset cover points
-------------------------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - random accesses to every register at several clock ratios against a
       register model
     - ``regs_random``, ``regs``
   * - PSLVERR during line reset, registers back at reset values
     - ``regs_line_reset``
   * - reset of each domain alone in mid-access, an access in the first cycle
       after each reset, no lost or duplicated write
     - ``reset_line_mid_access``, ``reset_apb_mid_access``, ``regs``
   * - reset of each domain alone in mid-traffic
     - ``reset_mid_traffic``
   * - stopped line clock, time-out, pending and recovery (SR-3)
     - ``line_clock_stop``, ``regs``
   * - interrupt enable, write-one-to-clear, and a clear meeting a new event
     - ``irq``, ``regs``, ``probe_back_irq_w1c``
   * - APB traffic during delivery, snapshot consistency, SFC capture
       across a carry into bit 32
     - ``probe_back_apb_traffic``, ``regs_traffic``
   * - line reset during delivery and around the last beat
     - ``probe_back_line_reset``
   * - APB reset alone while frames with errors are delivered, some with a
       read in flight, SYNC_STATUS read first after each, every beat
       against the model
     - ``ds_apb_reset``, ``ds_apb_reset_w32``

Upstream cover points
---------------------

Every top-level upstream test runs through ``dv/top/us_env.*``, which checks
every verdict and its edge, every outcome, every transmit bit and every
``tx_en`` bit against the model in ``dv/model/us_model.*``, and the
invariants: grants never reorder, vanish, duplicate or overlap, and every
accepted grant gets one verdict and at most one outcome, in order.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - burst timing target: 10,000 random grants per build, first preamble
       bit and both ``tx_en`` edges on the predicted bit, random bit offsets,
       delays, strobe phases and payload backpressure
     - ``us_random_*`` (four builds)
   * - every upstream codeword against reedsolo and the keystream against
       NumPy
     - ``us_reedsolo``, ``rs_encoder_w32``, ``rs_encoder_w64``
   * - each rejection at its exact boundary and one bit either side
     - ``us_boundaries_*``, ``us_sched_*``
   * - a map of ``max_grants`` grants in as many cycles with
       ``max_eqd_frames`` frames pending, and a full queue
     - ``us_queue_full_*``, ``us_sched_*``
   * - equalization delay changed with grants pending on both sides (DR-1)
     - ``us_eqd_change_*``
   * - a grant spanning a downstream frame boundary, the first and the last
       word of the upstream frame
     - ``us_frame_span_*``
   * - rejected, flushed, underrun and long packets followed by bit-exact
       bursts (DR-2, SR-2)
     - ``us_payload_errors_*``, ``us_rejected_between_*``, ``us_underrun_*``
   * - profile commit with grants on the old bank, pending read (DR-4)
     - ``us_profile_commit_*``, ``regs_profiles``
   * - loss of sync with grants queued and a burst in flight, a grant for a
       frame before the loss, relock (DR-5, SR-1)
     - ``us_loss_*``, ``us_flush_*``
   * - payload at the stated minimum duty with no underrun, and below it
       (DR-7, UR-1)
     - ``us_duty_*``, ``us_builder_*``
   * - two bursts in one transmit word at every relative bit position
       (DR-9)
     - ``us_two_per_word_*``, ``us_builder_*``
   * - FEC on and off, short final codewords of 1 to 57 words, one full
       codeword
     - ``us_fec_*``, ``us_builder_*``
   * - line clock stopped during a burst (SR-3, UR-2)
     - ``us_clock_stop_*``, ``line_clock_stop``, ``regs``
   * - line reset and APB reset alone in mid-traffic, a grant, a payload beat
       and an access in the first cycle after (SR-4)
     - ``us_line_reset_*``, ``us_apb_reset_*``
   * - strobe phase change mid-burst (UR-7), two and eight profiles
     - ``us_builder_*``
   * - the review cases: backward SFC jump, lag lowered between grants, an
       idle period past the time-base half range (UR-4, UR-6, UR-8)
     - ``us_review_*``
   * - grants on every frame across the SFC wraparound and across a
       forward and a backward SFC jump
     - ``us_sfc_edges_*``
   * - grants on every frame of a downstream line with corrected and
       uncorrectable codewords, bursts of bit errors and corrected PSBd
       structures, and frames whose SFC fails HEC: their grants get
       BAD_FRAME, and each holds a place in the frame table that pushes
       the oldest frame out
     - ``us_line_errors_*`` (four builds)
   * - loss of signal while the last frame's PSBd is being decoded (CR-1)
     - ``us_loss_in_decode_*``
   * - loss on the first and last word of a burst and one edge either side,
       at X and at X + 48
     - ``probe_us_loss_edges*``
   * - ``EQ_DELAY`` accesses ending just before and starting just after the
       PSBd edge
     - ``probe_us_eqd_edges*``
   * - a full queue flushed and refilled at once, a check edge next to an
       outcome (CR-2)
     - ``probe_us_queue_refill*``
   * - SFC low-byte aliasing against the frame table
     - ``probe_us_sfc_alias*``
   * - a whole frame of bursts at the smallest spacing, every profile, FEC
       on and off
     - ``probe_us_min_spacing*``
   * - packets one word short and long with partial TKEEP and an empty last
       beat
     - ``probe_us_tlast_edges*``
   * - profile commits around the check edge (CR-6)
     - ``probe_us_commit_edges*``
   * - bursts across the wrap of the 2^26 time base
     - ``probe_us_wrap*``

Time-of-day cover points
------------------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - timestamp target: the PSBd timestamp equal to the model to the bit,
       random bit offsets, internal and compatibility mode, rate and phase
       steps between captures, arrival offsets from 0 to 2W - 2
     - ``tod_capture_*`` (four builds, both modes), ``tod_w32``, ``tod_w64``
   * - SFC wraparound and jumps around the programmed superframe, a
       discarded frame at it, loss of sync before it: missed status and
       interrupt (DR-6)
     - ``tod_sfc_edges``, ``tod_sfc_edges_w32_compat``
   * - 1PPS across second boundaries after a set, positive and negative
       steps, the seconds wrap
     - ``tod_pps``, ``tod_pps_w32``, ``regs_tod_commands``
   * - line reset and APB reset with a capture armed, an access in the
       first cycle after each
     - ``tod_resets``, ``tod_resets_w32``
   * - steps of -1, +1, the clamp value and beyond, each landing on the
       edge that crosses a second, and the seconds 0 and 2^48 - 1
     - ``probe_tod_steps*``
   * - an arm swept around the PSync of the frame it programs, and loss of
       signal at nine distances after that PSync (CR-7)
     - ``probe_tod_capture_now*``

A command of ``TOD_CTRL`` takes effect at one edge inside its APB access,
which the testbench cannot see. The model keeps every admissible edge as a
hypothesis, drops those that the observed ``tod_sec`` and ``tod_ns``
contradict, and requires each capture to equal one surviving hypothesis to
the bit.

Parameter-range and bit-slip runs
---------------------------------

The two parameter-range configurations run the top-level harness in short
form, each built from its own configuration struct: ``range_min`` (XG-PON,
W = 32, 4 grants, no delay frames, 2 profiles, PSync distance 0) and
``range_max`` (XGS-PON, W = 64, 64 grants, four delay frames, 8 profiles,
distance 4).

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - lock from random bit offsets in both modes, and frames with 16
       symbol errors in every codeword delivered bit-identical
     - ``range_*_ds_lock_offsets``, ``range_*_ds_throughput``
   * - random grants, every burst exact to the bit
     - ``range_*_us_random``
   * - a full grant queue (4 and 320 grants)
     - ``range_*_us_queue_full``
   * - an equalization-delay change with grants pending, at four delay
       frames
     - ``range_max_us_eqd_change``
   * - timestamp captures, to the bit
     - ``range_*_tod_capture``
   * - burst timing and timestamps after more than 2W slips since the line
       reset, at both widths
     - ``slip_us_timing_*``, ``slip_tod_capture_*``
   * - bursts and timestamps exact to the bit after changes from
       compatibility to internal mode in hunt, which keep the slips, with
       the arrival offset s + o at W or more in one internal-mode lock and
       below W in the other, at the four builds
     - ``slip_mode_change_*``, ``slip_tod_mode_change_*``,
       ``onu_slip_tod_mode_change_*``
   * - timestamps to the bit after a line reset in mid-traffic that follows
       a bit-slip lock, relocked with slips from the word boundary of no slip,
       at both widths
     - ``tod_slip_line_reset_*``
   * - a line reset in the middle of a delivered frame after a bit-slip
       lock, then as many slips again, sync at the second PSync and the
       frames delivered, at both widths
     - ``ds_lock_line_reset_*``
   * - random register accesses and both profile banks against the register
       model, with the build's limits and clamps
     - ``regs_random_range_*``, ``regs_profiles_range_*``

``range_min`` has no delay frames, so its delay is always 0 and it has no
delay change to run. The testbench's deserializers follow the latency
contract of the specification, so the latency returns at every W-th slip
and W - 1 bits are delivered again. ``ds_lock_offsets_*`` and the bit-slip
probes cross that point many times. At a line reset the deserializers return
to the word boundary of no slip.

The mode-change runs first lock in compatibility mode with the PSync W/4 to
W - 2 bits into the word. Each later mode is written during a loss of signal
of 400 cycles that starts 2,000 cycles after a PSync, and the line drops bits
during the loss to place the PSync at the chosen offset of the slipped words.
Between the two internal-mode locks, a compatibility-mode lock slips the
deserializer on to another count. Each burst run puts two or more grants on
every frame with ``ISSUE_LEAD``, ``EQ_DELAY`` and ``RESPONSE_TIME`` at their
reset values. Each timestamp run arms the capture for the second frame after
each internal-mode sync and for the next frame after each compatibility-mode
sync.

Framing sublayer
----------------

The subsystem tests drive ``hbl_onu`` through the same C++ harness, built
around the testbench ``dv/onu/tb_onu.sv`` under the build names ``onu_``
followed by a build (``onu_xgspon_w64``, ``onu_range_min`` and so on).
Every subsystem test below runs at the four shipped builds, some at the
parameter-range builds too, and the variants named by a suffix (such as
``_chain`` or ``_wide``) at one or two of them, as ``dv/tests.list``
gives. The
SDU source ports reach the harness. The line carries XGTC frames built by
the model's OLT side. The PHY model predicts what the PHY delivers, and the
framing sublayer model (``OnuPredictor``) predicts the XGEM stream, the PLOAM
receive FIFO, the grant descriptors of the bandwidth map, the counters and
the interrupt status from that delivery.

The downstream tests keep the upstream side simple. They enable upstream
with ``RESPONSE_TIME`` and ``EQ_DELAY`` at 0, the largest ``ISSUE_LEAD`` and
one burst profile, and keep every burst of profile 0 in XGS-PON below start
32,769 less the delay of the serial-number pair in force. The PHY then rejects every grant (LATE,
BAD_PROFILE or BAD_FRAME) a few cycles after taking it, the framer drops
its list, and no SDU is requested. A map with at most ``max_grants`` bursts
and at most ``max_allocs`` x (``max_eqd_frames`` + 2) allocations of this ONU
therefore never meets a full descriptor FIFO or allocation queue, and the
model checks that the stimulus keeps to this. With upstream disabled the
PHY takes nothing, and the model keeps count of both until it is enabled
again. Before the serial-number pair replaced the random-delay generator,
the bandwidth-map part of the model was also compared offline with the
independent model of the bandwidth map's unit testbench on random maps with
chains, HEC errors, table hits, random delays, saturated lengths and both
kinds of drop, and they agreed. That comparison has not been repeated on
the present rules.

Every subsystem test checks the following:

* every XGEM frame of an enabled port that XGEM decryption does not drop
  reaches the stream exactly once, in order, with the predicted payload,
  TKEEP and TUSER on every beat (``XgemStreamChecker``), and nothing else
  reaches it;
* every PLOAM message that the model keeps is read over APB from the receive
  window in order, all 14 words of it, and no other message is read;
* every grant descriptor that the PHY takes inside ``hbl_onu`` (valid and
  ready at one edge) equals the model's next one, tag and ``start_ref``
  included, a descriptor does not change while it waits, and at the end no
  predicted descriptor is left untaken;
* after a counter snapshot at the end, the 21 downstream counters and
  ``IRQ_STATUS`` equal the model's, ``GRANTS_REJECTED`` counts every
  descriptor taken, and the other upstream counters and every
  ``TCONT_LOST`` count are 0.

The Port-ID table and the ONU-ID are written, and the receive FIFO is read,
in the middle of a frame, so that the model applies them between the same
two frames as the design. Where a configuration changes, the frame in whose
middle it is written carries no PLOAM message and only idle XGEM frames.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``onu_ds_random_*``
     - random frames (80 at each of the four builds, 200 in the long run
       and 12 at each range build): up to 40 allocation structures, 4 PLOAM
       messages and 200 XGEM frames of up to 2,000 bytes, runs of 0- to
       4-byte frames, nonzero padding, headers and structures with 1 to 3
       flips, uncorrectable codewords in one frame of six and one more
       inside the payload of a delivered frame in every sixteenth frame,
       and a bit-error rate of 10^-5; the FIFO is read in every frame. The Alloc-ID table
       holds the broadcast Alloc-ID with ``random_delay`` and one Alloc-ID
       in two entries with different ``random_delay`` flags, the FEC flags
       and the committed serial-number pairs are random, and chains, orphans
       and delayed bursts must occur
   * - ``onu_bwmap_max_*``
     - a map with ``max_allocs`` allocations of this ONU in ``max_grants``
       bursts, some with lengths past 65,535, all taken; with upstream
       disabled, a map with three bursts more than the FIFO holds (3
       ``BURSTS_DROPPED``), and a map whose chains fill the queue to two
       places short, then a burst that does not fit, one of two that fills
       it and one past it (2 ``ALLOCS_DROPPED``); upstream enabled between
       and after them, and random maps after that. Also at both range builds
   * - ``onu_tables_*``
     - writes in the payload of a frame under traffic that apply from the
       next frame: Alloc-ID entries added (the broadcast one too), removed
       and given ``random_delay``, Port-ID entries added, removed, moved
       and marked OMCI while the frame carries none of their ports, the
       ONU-ID changed, unassigned and assigned again, and the FEC flags
       and the serial-number pair (delay 0 included) changed
   * - ``onu_resets_*``
     - an APB reset at a random word of a frame under traffic, after which
       the configuration, the interrupt status and the traffic go on and an
       access in the first cycle after the reset completes; then a line
       reset in the payload of a frame whose map and PLOAM messages have
       been taken, after which every register of the framing sublayer reads
       its reset value (``SN_PAIR`` and ``PLOAM_DEFAULT``\ k 0, counters
       and ``IRQ_STATUS`` 0, the receive FIFO empty), an access in the
       first cycle after it applies or ends with PSLVERR, and traffic after
       the new lock is exact with the tag count restarted and bank 0 in
       force
   * - ``onu_ds_line_rate_*``
     - three frames of back-to-back XGEM frames of 0 to 4 payload bytes, all
       of enabled ports, none lost
   * - ``onu_ds_align_*``
     - four frames of back-to-back XGEM frames of every PLI modulo 8, at
       least two of each, with padding bytes and the XGS-PON trailer of
       random values, so that each next header is found only by the padding
       rule of the mode; every frame delivered
   * - ``onu_ds_tail_*``
     - the end of the payload: a last header in the 8 bytes before
       ``payload_end_word``, a frame padded up to it, a PLI that reaches word
       33,858 (past the payload in XGS-PON, the frame's last word in
       XG-PON) and a PLI far past it (``loss_pli``), and an XGS-PON trailer
       of values that the receiver must ignore
   * - ``onu_bwmap_pair_*``
     - bursts of a random-delay entry under committed pairs, each
       descriptor with the delay of the pair in force; with upstream
       disabled a PLOAMu burst holds its bank, so a commit into the other
       bank is taken and the next one, into the held bank, is refused
       (PLOAM_TX_REFUSED); upstream enabled again drops the held lists and
       frees the bank, and the largest delay of the mode is added in full
       to a StartTime at the end of the frame; ``SN_PAIR`` and
       ``PLOAM_DEFAULT``\ k read against the model after each step
   * - ``onu_ds_hec_*``
     - an HLend with three flips (frame dropped and counted), XGEM headers
       with two flips in a whole frame, one header with three flips, a
       header with a correct HEC in an uncorrectable codeword, a PLI that
       runs past the payload, and a loss of signal inside an XGEM frame of
       an enabled port, then resync
   * - ``onu_hec_fields_*``
     - four frames with an HLend of 0 to 3 flips, the first three with
       eight allocation structures of other ONUs of 0 to 3 flips each and
       XGEM headers of 0 to 2 flips, then a frame with one header of three
       flips half-way; the corrections, failures and the HEC loss counted
       exactly
   * - ``onu_ploam_*``
     - PLOAM messages for this ONU, for others and broadcast while the
       ONU-ID is unassigned, assigned and changed, fifteen messages with no
       read between them (overflow, ``PLOAM_RX_OVERFLOW``), and messages in
       an uncorrectable codeword (kept with ``errored``)
   * - ``onu_phy_targets_*``
     - 20 frames with 16 symbol errors in every codeword, locked at a
       random bit offset on the second PSync, every frame accepted by the
       framing sublayer and the PHY's counters equal to the PHY model's
   * - ``onu_lock_offsets_*``
     - the PHY's lock target through ``hbl_onu`` at eight random bit offsets
       in internal (``_int``) and compatibility (``_compat``) mode, sync at
       the second PSync; the PHY's stream stays inside, so sync, slips and
       counters are checked through the registers and events
   * - ``onu_decoys_*``
     - three decoys a frame, locked at the second true PSync, and 20 frames
       of four to eight decoys with no false lock (``onu_decoys_dense_*``),
       checked through the registers and events
   * - ``onu_tod_capture_*``
     - the PHY's timestamp target through ``hbl_onu``, in internal mode at
       W = 64 and in compatibility mode at W = 32, each capture equal to the
       model to the bit
   * - ``onu_irq_*``
     - the ``irq`` pin as the OR of both blocks' interrupts: a PHY event
       alone, a framing sublayer event alone and both at once, cleared in
       either order and masked by each block's enables in turn, with the
       pin checked within the synchronizer latency of every access

The upstream tests (``dv/onu/onu_us_env.*``) put bandwidth maps into the
frames and drive the SDU source ports from the model's SDU source, which
answers each request after a random latency of 1 to 40 cycles unless a test
fixes it. The Alloc-ID table, the PHY's profiles, ``FEC_CTRL`` and the
upstream registers are written before the line starts. Each frame's arrival
T = eW + s + o is taken from the word that the SerDes model delivers with
the PSync's first bit, with the slips applied to that word, so it follows
slips, losses of signal and mode changes. Every upstream test checks the
following:

* ``rx_slip`` pulses only while ``SYNC_CTRL.compat`` is 1, at least 32
  cycles apart;
* each grant descriptor on the link between the bandwidth map and the PHY
  equals the bench's framing sublayer model's, serial-number delay and
  drops included, in order, and the allocation lists that the packets are
  predicted from come from the same model;
* each verdict has the tag, status and edge that the PHY model gives for
  the descriptor, and each outcome is the one that the PHY model derives
  from the edges at which the packet's words were taken;
* the SDU requests are exactly one per allocation of each issued grant, in
  order, with its T-CONT and budget, and none for a rejected grant;
* each packet has exactly the descriptor's length and equals the model's
  packet predictor word for word (header, PLOAMu, DBRu, XGEM frames, idle
  fill and BIP);
* ``tx_en`` and ``tx_data`` equal the burst that the PHY model builds from
  that packet at the predicted u0, bit for bit, so the first preamble bit
  and both ``tx_en`` edges fall on the predicted bits;
* every sent burst passes the model's OLT receiver (descrambling, RS check,
  header and XGEM HECs, DBRu CRC, BIP), and every SDU given for sent bursts
  is rebuilt once and in order for its T-CONT;
* at the end, the bandwidth map's counters, ``TCONT_LOST`` and
  ``TCONT_LOST_BYTES`` of every T-CONT equal the model's.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``onu_us_random_*``
     - 200 frames (20 in the parameter-range builds, with at most two
       bursts a frame in ``range_min``) of up to 8 bursts of 1 to 12 chained
       allocations (the longest chain that the stated ``ISSUE_LEAD`` rule
       covers at the width), DBRu on half of them, PLOAMu on one burst in eight
       with three messages queued and a default one, five T-CONTs with SDUs up
       to 8, 64, 600 and 16,383 bytes and one empty, other ONUs' structures
       between and inside chains, FWI bits, and a few bursts close enough to be
       rejected as OVERLAP; ``_flips``: 40 frames with 1 to 3 bit flips in one
       allocation structure in eight
   * - ``onu_us_timing_*``
     - the burst-timing target through ``hbl_onu``: 313 frames of 32
       bursts (the build's grants a frame) for this ONU, 10,016 grants,
       mostly one to three allocations of 1 to 16 words, gaps drawn around
       the smallest spacing that avoids OVERLAP (6 % below it), random
       profiles, laser lead and lag, FEC, DBRu and PLOAMu flags, other
       ONUs' structures between the bursts and nine or ten ``EQ_DELAY``
       changes of up to two frames a run; every issued burst exact to the
       bit
   * - ``onu_us_line_rate_*``
     - four full-frame grants of back-to-back 1- to 8-byte SDUs with the
       source at 40 cycles, in one allocation and in a chain of eight
       (``_chain``), with ``ISSUE_LEAD`` at the stated minimum, so no
       UNDERRUN; ``_below`` sets it one step lower, where UNDERRUN is
       allowed and every other check holds
   * - ``onu_start_ref_*``
     - StartTime 0, 1, mid-frame and the last two words of the frame with
       0, 1, 2 and 255 preamble repeats (``_random``: random repeat counts),
       so preambles start before the upstream frame start
   * - ``onu_random_delay_*``
     - serial-number grants (PLOAMu, GrantSize 0) of a random-delay entry at
       StartTime 0, mid frame and 9,719 in the mode's unit, ONU-ID
       unassigned, under committed pairs with delays from 0 to the largest:
       each response exactly its delay after its StartTime, with the default
       message of the bank it took, descrambled with the StartTime as
       received; a pair used again when not refreshed, a commit between two
       grants that applies to the second, and a refused commit while the
       other bank is referenced (``_wide``: the delay that puts a response
       on the PHY's last accepted start)
   * - ``onu_us_grant_edges_*``
     - StartTime 0, 1 and 9,719 in the mode's unit, GrantSize 1 with and
       without DBRu, 2, the largest whose burst the PHY accepts and one past
       it (BAD_FRAME), every burst to the bit and rebuilt by the OLT
       receiver; in XGS-PON the one-unit allocation with DBRu leaves exactly
       one idle frame of PLI 0 and 4 zero bytes, and a whole-frame
       allocation of the empty T-CONT is filled with idle frames of the
       largest PLI
   * - ``onu_us_fragments_*``
     - bursts of up to 8 allocations for three T-CONTs, one of them of
       16,383-byte SDUs that each run across many allocations, with the SDU
       that ends each answer drawn at random, filling the budget exactly
       (``_exact``), leaving 4 bytes (``_leave4``) or 8 bytes (``_leave8``),
       or larger than what is left (``_larger``)
   * - ``onu_us_budget_cut_*``
     - every answer runs one SDU past its budget, so a fragment is cut in
       every allocation; packets are compared, SDUs are not
   * - ``onu_us_rejects_*``
     - BAD_PROFILE (profile 3 with ``PROFILE_COUNT`` 3), BAD_FRAME (a chain
       longer than the frame), LATE (StartTimes below 600 with a
       ``RESPONSE_TIME`` of 4,096) and OVERLAP (bursts that touch) among
       sent bursts
   * - ``onu_us_eqd_max_*``
     - ``EQ_DELAY`` changed under traffic to the largest delay, every map
       holding ``max_allocs`` allocations with a final burst of half the
       frame, ``ISSUE_LEAD`` at the stated figure for that chain at 40
       cycles: every burst sent
   * - ``onu_us_ploam_*``
     - the PLOAM transmit FIFO filled to its depth with one send refused
       (``PLOAM_TX_STATUS.count``), sent in order with the queue status bit,
       then the default message, a refill while no packet is being built,
       ``IND.reserved`` and the ``dying_gasp`` input
   * - ``onu_us_line_reset_*``
     - a line reset while a burst is on the line and one while the source
       answers, the configuration written again, every later burst checked
   * - ``onu_us_apb_reset_*``
     - three APB resets while bursts are on the line, with no effect on them
   * - ``onu_us_flush_*``
     - a loss of signal while a burst is on the line and one while grants
       wait for their issue: FLUSHED verdicts with no SDU request, ABANDONED
       bursts whose packets are still built in full; ``_underrun`` adds
       UNDERRUN with ``ISSUE_LEAD`` at its floor and chains of up to 12
   * - ``onu_slip_mode_change_*``
     - a lock in compatibility mode with the PSync a quarter to three
       quarters of a word into the deserializer's word, a loss of signal of
       400 cycles 2,000 cycles after a later PSync with ``SYNC_CTRL`` written
       to internal mode during it and no line reset, and the line going on
       with its PSync at another bit of the slipped words, then the same
       back to compatibility mode, with more slips, and to internal mode
       again. One internal lock has s + o of W or more and the other less.
       ``SYNC_STATUS.bit_offset`` is checked at every lock, ``rx_slip``
       stays low in internal mode, and two frames of two bursts (random
       start, length and profile) follow each lock, every burst exact to
       the bit
   * - ``onu_gate_traffic_*``
     - four frames with a map of one to three bursts of two T-CONTs, with
       SDUs of up to 64 and 1,500 bytes, beside encrypted and clear XGEM
       frames downstream (see XGEM decryption). It is short enough for a
       netlist

The rules that differ by PON mode and the serial-number pair are tested as
below. The subsystem tests named run at the four shipped builds and check
everything listed above for their direction.

.. list-table::
   :header-rows: 1

   * - What is tested
     - Where
   * - downstream XGEM frames of every PLI modulo 8, each next header found
       at the 8-byte alignment, padding bytes of any value ignored, a
       payload that ends at word 33,856 before the FS trailer, a trailer
       word of any value never delivered or judged, and a PLI that runs
       into the trailer lost as ``loss_pli``
     - ``onu_ds_align_*``, ``onu_ds_tail_*``, ``xgtc_parse_*``,
       ``xgem_rx_*``
   * - descriptors from StartTime and GrantSize at their edges: StartTime
       0, 1, 9,719 and a value whose start passes 65,535, GrantSize 0 and
       1, the length saturated at 65,535, and a series longer than the
       upstream frame rejected as BAD_FRAME
     - ``onu_us_grant_edges_*``, ``xgtc_bwmap_*``
   * - the padding bytes 0x55 of every fragment length modulo A, the idle
       fill with frames of PLI 16,376 and 16,380, the single idle frame of
       PLI 0 when 8 bytes are left, and the 4 zero bytes after the budget
       of an XGS-PON allocation with a DBRu, each packet word for word
       against the model's packet predictor
     - ``onu_us_grant_edges_*``, ``onu_us_fragments_*``, ``xgtc_us_*``
   * - serial-number pairs: a commit while a bank is referenced refused
       (``SN_PAIR.busy``, PLOAM_TX_REFUSED), a commit in the cycle of a
       burst close, references released by a sent PLOAMu and by rejected
       and flushed grants, one pair used by several responses,
       ``SN_PAIRS_USED`` and SN_PAIR_USED, every response sent with the
       message of its bank and descrambled with the seed of the received
       StartTime, and starts past the frame up to the PHY's limit
     - ``onu_random_delay_*``, ``onu_bwmap_pair_*``, ``xgtc_us_*``
   * - the PHY's start limit with ``start_ref`` at 1, a start below
       F + ``max_random_delay_words`` issued and timed from the same frame,
       one at the limit rejected as BAD_FRAME
     - ``us_start_ref_limits_xgspon_w64`` and ``us_start_ref_limits_xgpon_w32``
       (starts at F - 1, F, F + ``max_random_delay_words`` - 1 and F +
       ``max_random_delay_words`` with ``start_ref`` at 1, and the same
       starts with ``start_ref`` at 0, whose limit stays F), ``us_sched_*``

After a loss of signal the checks are looser until the resync. A grant of a
frame from before the loss may get any rejection, and a burst whose window
was open may be abandoned, with any ``tx_en`` and ``tx_data`` in its window
from the loss on.

XGEM decryption
---------------

The decryption tests drive ``hbl_onu`` as the other subsystem tests do, and
each runs at the four shipped builds (``_xgpon_w32``, ``_xgpon_w64``,
``_xgspon_w32`` and ``_xgspon_w64``) with seed 1, the default of
``dv/tests.list``. The model's OLT side encrypts the payload it builds for
each port, key index and key, with AES-128 and the counter mode written in
``dv/model/`` from FIPS PUB 197 and the specification, and the framing
sublayer model predicts the clear payload, the drops, the counters and the
interrupt status. Besides the checks of every subsystem test, each
``onu_decrypt_*`` test checks the following:

* every beat at the XGEM stream port, decrypted or in clear, has the
  predicted data, TKEEP, TLAST and TUSER, the key index as received, and
  every byte that TKEEP does not keep is zero;
* no beat of a dropped frame reaches the port, and every frame that enters
  the stage without reaching the port is one that the model drops or one
  that a line reset caught in the stage;
* every beat leaves the port exactly 12 cycles after it entered the stage,
  with the same TKEEP and TLAST;
* every beat that keeps a byte leaves the port 22 cycles after the payload
  beat that brought its last word into the XGEM receiver, or later only
  while the port carries another beat in every cycle between (the W = 64
  output queue);
* after a snapshot at the end, the seven decryption counters,
  ``XGEM_DELIVERED``, ``XGEM_ERRORED`` and ``IRQ_STATUS`` equal the model's.

The testbench ``dv/onu/tb_onu.sv`` reads these signals inside ``hbl_onu``
besides its ports. A gate-level build keeps only the link tap, which it
reads from an RTL copy beside the netlist, as a netlist has no such
hierarchy.

.. list-table::
   :header-rows: 1

   * - Tap
     - Signals
     - Used for
   * - link between the PHY and the framing sublayer
     - ``grant_req``, ``grant_rsp`` and the upstream stream ``us_*`` of
       ``hbl_onu``
     - the descriptor, verdict and packet checks of every subsystem test
   * - key slots at the stage's input
     - ``u_xgtc.u_xgem_decrypt.key_slots``
     - the cycle in which a commit or a clear reaches a slot, reported one
       edge later, so that the model applies it to the same frames as the
       stage
   * - payload beats at the XGEM receiver's input
     - ``u_xgtc.u_xgem_rx.pay_side``, ``pay_keep`` and the SFC of
       ``u_xgtc.u_xgem_rx.frame``
     - the latency from the receiver
   * - beats at the stage's input
     - ``u_xgtc.u_xgem_decrypt.s_tvalid``, ``s_tkeep``, ``s_tlast`` and
       ``s_tuser``
     - the latency in the stage, and the frames that it drops

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``onu_decrypt_line_rate_*``
     - three XGTC frames of back-to-back encrypted XGEM frames of 0 to 4
       payload bytes, one in 40 of 16 or 17, on two unicast and two broadcast
       ports, so on all four slots, half of them on slot 0. Every frame sent
       is decrypted and none is lost or dropped. In the second frame the key
       of slot 0 is committed at varied times, up to 100 times, until one
       commit falls in the cycle of a first beat at the stage and another in
       the cycle before one. The key that each frame took must then pin the
       stage's latency at exactly 12 cycles. The decrypted frames are written
       to ``decrypt_line_rate_frames.txt``.
   * - ``onu_decrypt_long_*``
     - three XGTC frames, each filled with encrypted frames of PLI 16,000 to
       16,383 (the first of 16,383) on a unicast and a broadcast port, then a
       filler and a last frame that ends at the payload end. The last frame
       has 1 to 8 bytes with its header in the 16-byte block of the largest
       IFC that carries payload, 9 to 16 bytes, and 16,000 bytes in turn.
       Every frame is decrypted. The decrypted frames are written to
       ``decrypt_long_frames.txt``.
   * - ``onu_decrypt_random_*``
     - four XGTC frames with at least 200 XGEM frames at the stage, of 0 to
       599 bytes with runs of 3 to 12 frames of 0 to 4 bytes, key index 0 to 3
       at random and one in 16 idle. The Port-IDs have key type none (the OMCI
       port), unicast (two), broadcast and reserved, one is in a unicast and a
       broadcast entry (type 3) and one in a none and a unicast entry
       (unicast). The OLT also encrypts for the ports that the ONU drops, and
       one random slot is left not valid in the ONU. The second and fourth
       frames each have two uncorrectable codewords inside XGEM frames, one
       decrypted and one dropped where there are both. The SFC starts at
       2^51 - 2, so two frames have bit 50 set and the third wraps to 0. The
       run must give at least 25 frames decrypted, 10 in clear, 5 drops for
       key index 3, 5 for the key type, 1 for a slot not valid, an errored
       frame decrypted and frames decrypted on both sides of the wraparound.
       The decrypted frames are written to ``decrypt_frames.txt``.
   * - ``onu_decrypt_keys_*``
     - one XGTC frame of at least eight frames of 8,000 to 11,999 bytes on
       slots 0, 3, 1 and 2 in turn. In the middle of the second frame of each
       slot, slots 0 and 1 get a new key and slots 3 and 2 are cleared, and
       every frame in flight at these changes must finish with the key it
       took. Two XGTC frames of mixed frames of every slot follow, on the
       OLT's new keys, which slots 0, 2 and 3 receive in the middle of the
       first. Slot 1 is then committed from the cleared staging register (a
       valid key of 0), ``KEY_STATUS`` is read against the model, and exactly
       12 slot changes must have been seen, the four loads included. In the
       last frame, of frames of 0 to 8 bytes mostly on slot 0, slot 0 is
       committed at varied times until the stage's latency is pinned at 12
       cycles, as in ``onu_decrypt_line_rate``. The run must give 2 drops for
       a cleared slot, a frame on the zero key and 2 frames decrypted with
       each slot.
   * - ``onu_decrypt_drops_*``
     - two XGTC frames, each of three rounds of a frame of 0 to 1,499 bytes
       for every key index on every port as far as they fit, shuffled, with
       three uncorrectable codewords inside XGEM frames. The ports have key
       type none, unicast (the OMCI port), broadcast and reserved, one is in a
       unicast and a broadcast entry and one in a none and a broadcast entry,
       and slots 1 and 2 are not valid in the ONU. A snapshot in the payload
       of the second frame must give ``XGEM_DELIVERED``, ``XGEM_ERRORED`` and
       the sum of the drop counters as counted at the port, give or take the
       events within 2 cycles of the write (AD-1), with 10 packets and 10
       drops before it at least, and the snapshot at the end must give them
       exactly. XGEM_KEY_DROP must be set, drive ``irq`` when enabled and
       clear. The run must give 6 drops for key index 3, 12 for the key type
       (2 each for none, reserved and the OR of two entries), 4 for a slot not
       valid, 6 frames decrypted, and errored frames both decrypted and
       dropped.
   * - ``onu_decrypt_pli_*``
     - nine XGTC frames on a unicast and a broadcast port. The first holds
       three rounds of frames of every PLI modulo 16 (16k + r, k up to 9) and
       one of PLI 0. A loss of signal of 300 words then falls a random
       distance into an encrypted frame of 2,000 to 3,000 bytes, and a second
       one on the codeword boundary just after the header of an encrypted
       frame, so that one payload word of it arrives in XGS-PON and none in
       XG-PON, each followed by three frames of small frames. The run must
       give 2 frames of each PLI modulo 16 and 2 of PLI 0 decrypted to the
       plaintext sent, 2 truncated encrypted frames, the second cut at its
       boundary, and in XG-PON a truncated frame that ends in a beat that
       keeps no byte (AD-2).
   * - ``onu_decrypt_resets_*``
     - seven XGTC frames of encrypted frames of 0 to 399 bytes on a unicast
       and a broadcast port. An APB reset alone of 1 to 40 APB cycles, at a
       random point of the second half of the first frame while a packet
       enters the stage, is followed by a read of ``KEY_STATUS`` in the first
       cycle after it, which must give 0xF, and no slot may change through the
       second frame. A line reset alone, after the middle of the third frame
       while a packet enters the stage, is followed by the same read, which
       must give 0 or PSLVERR. The packets of that frame that left before the
       reset must be whole and in clear (10 at least, and one may be cut
       short), and a packet in the stage must never leave. The PHY and the
       table are configured again without keys, so the frames up to the fifth
       are dropped as slot not valid (10 at least), and the keys are then
       committed again (40 frames decrypted at least).
   * - ``onu_gate_traffic_*``
     - four XGTC frames, each with one XGEM frame on each key slot (key index
       1 and 2 on a unicast and on a broadcast port), one in clear on one of
       these ports, one in clear on a port with no key type, and 1 to 5 random
       frames, a third of them of other ports, all of 0 to 64 bytes, a quarter
       of them up to 2,000, shuffled. The frame of one slot, another in each
       XGTC frame, has PLI 0. Upstream, a map of one to three bursts of two
       T-CONTs, with SDUs of up to 64 and 1,500 bytes. Every XGEM frame for
       the ONU reaches the port once with the plaintext sent, every encrypted
       one is decrypted, and each slot decrypts 4 frames at least. Upstream it
       checks all that the upstream tests above check, with 4 bursts sent and
       4 SDUs rebuilt at least. The four slots are loaded before the line
       starts. On a netlist, which has no slot tap, the model takes the keys
       once ``KEY_STATUS`` reads all four valid. ``make pnr-gate`` runs it on
       each routed subsystem netlist, whose link the harness reads from an RTL
       copy beside it.

The AES-128 core and the counter mode are also checked apart from the
model.

.. list-table::
   :header-rows: 1

   * - Check
     - Id
     - What it checks
   * - AES-128 core testbench
     - ``aes128``
     - 5,190 blocks from ``dv/aes/gen_vectors.py`` with seed 1: the two known
       answers of FIPS PUB 197 (Appendix C.1 and Appendix B), kept in
       ``dv/tests/cases/``, back to back and each alone, all-zero and all-one
       keys and blocks, one key held while the block changes and the reverse,
       then random keys and blocks with a new key in every cycle, 1,500 back
       to back, runs with 1 to 3 idle cycles before 10 %, 50 % and 90 % of the
       blocks, and blocks alone. Each output comes 11 cycles after its input
       and equals the Python package cryptography's, and no idle cycle gives
       an output. A reset in a back-to-back run must flush the 11 blocks in
       flight, and a block launched in the first cycle after it must come out.
   * - independent check
     - ``decrypted_cryptography``
     - the Python package cryptography decrypts the ciphertext of every frame
       in the dumps ``decrypt_frames.txt`` of
       ``onu_decrypt_random_xgspon_w64``, ``decrypt_long_frames.txt`` of
       ``onu_decrypt_long_xgspon_w64`` and ``decrypt_line_rate_frames.txt`` of
       ``onu_decrypt_line_rate_xgpon_w32``. It forms the initial counter block
       itself from the SFC and ``hdr_word`` and the later ones in its own
       counter mode, and the result must equal the payload that ``hbl_onu``
       delivered. Each dump must hold exactly as many frames as the run's
       ``xgtc.decrypt_slot_*`` bins count. ``make`` orders the check after
       those runs and reads their dumps when their records passed. Otherwise
       it runs each test itself, with the seed and arguments of its line in
       ``dv/tests.list``.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - frames of each key index 0 to 3 on ports of each key type, with
       every slot used
     - ``onu_decrypt_random_*``, ``onu_decrypt_drops_*``,
       ``onu_decrypt_keys_*``, ``onu_decrypt_line_rate_*``,
       ``onu_gate_traffic_*``
   * - each drop cause
     - ``onu_decrypt_drops_*``, ``onu_decrypt_random_*``
   * - a commit applied in the cycle of a frame's first beat
     - ``onu_decrypt_keys_*``, ``onu_decrypt_line_rate_*``
   * - block starts at each width, at every beat that begins a 16-byte
       block, with a full and a partly kept beat
     - ``onu_decrypt_pli_*``, ``onu_decrypt_long_*``
   * - a beat of a decrypted frame that keeps no byte
     - ``onu_decrypt_pli_*`` (PLI-0 frames and truncation),
       ``onu_decrypt_line_rate_*`` and ``onu_gate_traffic_*`` (PLI-0 frames)
   * - a truncated decrypted frame that ends in a beat that keeps no byte
     - ``onu_decrypt_pli_xgpon_w32``, ``onu_decrypt_pli_xgpon_w64``
   * - a line reset while a packet enters the stage
     - ``onu_decrypt_resets_*``

``make formal`` proves that each keystream block that the stage launches
meets exactly the beats of its 16-byte block of the payload, by k-induction
of depth 24 in two tasks: ``w32`` at the parameter-range minimum (XG-PON,
W = 32) and ``w64`` at XGS-PON, W = 64. In the proof the cipher is
replaced by a stand-in of the core's latency that returns the counter block
XORed with the key. The tasks ``bmc_w32`` and ``bmc_w64`` check the same
properties by bounded model checking to depth 24 and are not part of ``make
formal``. ``make formal`` also runs the properties as concurrent assertions
in the simulator at both builds (``dv/formal/README.rst``).

Unit testbenches and proofs
---------------------------

The grant scheduler, the burst builder, the RS(248,232) encoder, the
time-of-day unit, the RAM wrapper (flop, one-bank and multi-bank forms) and
the statistics unit (up to the bit-error count saturation) have unit
testbenches: ``us_sched_*``, ``us_builder_*``, ``rs_encoder_*``, ``tod_*``,
``ram`` and ``stats_*``. The scheduler and builder benches also run the
parameter-range builds (4 grants with no delay and 2 profiles, 64 grants
with four frames and 8 profiles). The scheduler bench checks both start
limits at F - 1, F, F + ``max_random_delay_words`` - 1 and
F + ``max_random_delay_words``, bursts past the frame end with exact
starts, and the LATE and OVERLAP verdicts of the next frame's grants
around them.

Each unit of the framing sublayer has a testbench whose expected values
come from a Python model in its ``gen_vectors.py``, written from the
specification. Every one runs in both PON modes. A ``xgtc_parse`` or
``xgtc_us`` id without a mode is XGS-PON, ``xgtc_regs_w32`` is XG-PON and
``xgtc_regs_w64`` XGS-PON, and the range builds are those of the PHY.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Ids
     - What it checks
   * - frame parser and PLOAM receive FIFO
     - ``xgtc_parse_w32``, ``xgtc_parse_w64``, ``xgtc_parse_xgpon_w32``,
       ``xgtc_parse_xgpon_w64``, ``xgtc_parse_range_min``,
       ``xgtc_parse_range_max``
     - the same frames in each mode, with the payload end of the mode:
       frame records, units with their marks, payload beats, keep and
       errored lanes, truncation and the HLend outcomes
   * - XGEM receive
     - ``xgem_rx_xgpon_w32``, ``xgem_rx_xgpon_w64``, ``xgem_rx_xgspon_w32``,
       ``xgem_rx_xgspon_w64``, ``xgem_rx_range_min``, ``xgem_rx_range_max``
     - the XGEM stream and its events: every PLI modulo the alignment,
       padding of 0x55, frames that end at the payload end or leave
       exactly 8 bytes (and 4 in XG-PON), a PLI one byte past the end,
       truncation just after the PLI bytes, and table writes
   * - bandwidth map
     - ``xgtc_bwmap_xgpon_w32``, ``xgtc_bwmap_xgspon_w64``,
       ``xgtc_bwmap_range_min``, ``xgtc_bwmap_range_max``
     - descriptors, allocation queue entries, event totals and the
       ``pair_hold`` pulses, from maps with chains, HEC errors and both
       kinds of drop
   * - upstream framer with the PLOAM transmitter
     - ``xgtc_us_w32``, ``xgtc_us_w64``, ``xgtc_us_w32_seed2``,
       ``xgtc_us_w64_seed2``, ``xgtc_us_xgpon_w32``, ``xgtc_us_xgpon_w64``,
       ``xgtc_us_xgpon_w32_seed2``, ``xgtc_us_xgpon_w64_seed2``,
       ``xgtc_us_range_min``, ``xgtc_us_range_max``
     - every packet word for word, the requests, the events and the pair
       banks' commits and refusals, over groups with line resets, PLOAM
       transmit depths of 1, 4 and 8 and one group of three lists of Q
       allocations whose outcomes are held back, so that an allocation's
       close waits on the full byte-total FIFO and is released by the
       oldest outcome; the last group measures the sustained rate
   * - framing sublayer registers
     - ``xgtc_regs_w32``, ``xgtc_regs_w64``
     - every register against a register model, the pair registers and
       banks, the PLOAM windows, and line and APB resets, through the APB
       master shared with ``tb_regs``

``make formal`` proves the frame synchronizer's hysteresis by k-induction
at both widths, and the grant scheduler's ordering, queue room, bounded
issue and start limits in the smallest build (four grants) and in the same
build with one delay frame. In the framing sublayer it proves XGEM
delineation at both alignments and widths, the allocation lists of the
bandwidth map and the framer, and XGEM decryption at both widths. It checks
the packet length to a depth of 15 cycles. The same properties run as
assertions in the simulator
(``dv/formal/README.rst``).

The grant scheduler's counters and frame-time table also have small benches
of their own, ``us_counters`` and ``us_frame_table``. The first checks that
every counter reads the value of the last snapshot through any later traffic,
and that each rejection, underrun and length mismatch gives one event. The
second checks the table's entries, newest first, and each entry's upstream
frame start against a reference, with arrival offsets from 0 to 2W - 2 and
the line time wrapping, and that a frame whose PSync was marked before a
clear of the table never enters it. It runs at XG-PON W = 32
(``us_frame_table``) and XGS-PON W = 64 (``us_frame_table_xgspon_w64``).

Coverage
--------

Line and branch coverage of ``rtl/`` is measured by Verilator
(``--coverage-line``). The packages are built without it, as
``dv/coverage.vlt`` sets. Verilator writes no point of a package function
to the data, yet it counts them in every inlined call, and with them the
Galois-field multiplies of the RS decoder made a harness run with coverage
five to nine times slower than the same run without.

The CI coverage set is every unit testbench and the top-level tests named
in ``dv/tests_coverage.list``. ``make ci`` builds the Verilator runs of the
unit testbenches, and of any test marked ``line`` in that list, with
coverage, in the folder ``build/cov`` and in place of the runs without it.
No test of the PHY's harness is marked, because the unit testbenches alone
hit all but nine of the line and branch points that the whole set hits, and
a coverage build of a harness costs far more than the runs on it. The
subsystem top ``hbl_onu``, the framing sublayer's top ``hbl_xgtc`` and the
decryption stage have no testbench of their own, so
``onu_us_budget_cut_xgspon_w64``, ``onu_decrypt_drops_xgspon_w64``,
``onu_decrypt_keys_xgspon_w64`` and ``onu_decrypt_resets_xgspon_w64`` are
marked. Their harness build instruments only the new RTL
(``dv/coverage.vlt`` leaves the PHY's files out under
``HBL_COVERAGE_FRAMING_ONLY``, which
``dv/coverage.mk`` defines for the builds and tests named ``onu_*``), as
the PHY is measured by its own testbenches. The other top-level tests of
the list run without coverage and add their cover-point records only. The
record ``coverage.result`` merges the data and passes when lines and
branches of ``rtl/`` each reach 90 %, the same holds for the new RTL
alone and for each file of the decryption set (``hbl_aes128_sbox.sv``,
``hbl_aes128_key_step.sv``, ``hbl_aes128_round.sv``, ``hbl_aes128.sv``,
``hbl_xgem_decrypt.sv`` and ``hbl_xgtc_regs_keys.sv``), and every
cover-point bin of scope ``ci`` has a hit (below). The new RTL is every
file of ``rtl/hbl_xgtc.f`` that is not in ``rtl/hbl_onu_phy.f``, and
``rtl/hbl_onu.sv``, without the packages. A file of it with no point in the
data fails the record, except ``hbl_xgtc.sv`` and ``hbl_xgtc_regs.sv``,
which hold only instances and connections and no point. A run without data
or record, or with one older than the run, fails the record. ``make test
COVERAGE=1`` builds every Verilator run of the list with coverage instead,
and ``make coverage`` does that in its own folder and leaves annotated
sources there. The simulator
measures no coverage.

Counted cover points
~~~~~~~~~~~~~~~~~~~~

The cover points of the tables above that the coverage step counts are
named bins, listed in ``dv/cover_points.list`` with their scope. A bin of
scope ``ci`` must be hit by the CI coverage set, and one of scope ``full``
by the whole list (``make coverage``). The unit testbenches count with
covergroups, which Verilator records with the line data
(``--coverage-user``). The harness counts in ``dv/top/cover_points.cpp``,
called by its checkers once an event has been checked, and every Verilator
run of the harness writes its counts to ``NAME.bins``, beside its coverage
data or, in a run without coverage, beside its test record. The
coverage record fails when a top-level run has no fresh record, a line of a
record or of the list is not understood, or a bin of its scope has no hit,
and it names the bin. Bins counted but not listed are printed and not
checked. In the table, ``*`` in a bin or test name stands for the values
given in parentheses or for any part of a test's name. The top-level tests
named are those whose runs hit the harness bins, from the CI set for scope
``ci``, and the unit testbenches named count the covergroup bins.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins (scope)
     - Tests that hit them
     - Counted in
   * - HEC with 0 to 3 flipped bits on the SFC and on the PON-ID
     - ``ds.hec_sfc_flips_*`` and ``ds.hec_ponid_flips_*`` (0 to 3),
       ``cg_psbd_frames.cp_sfc_flips.flips[*]`` and
       ``cg_psbd_frames.cp_ponid_flips.flips[*]`` (0 to 3),
       ``cg_hec_flips.cp_flips.flips_*`` (0 to 4), all ``ci``
     - ``ds_psbd``, ``psbd_w32``, ``psbd_w64``, ``hec``
     - ``DsBench`` over the frames of each sync period of a passing run,
       ``tb_psbd_chain``, ``tb_hec_decoder``
   * - PSync distance 0 to 4, accepted at the distance and refused at one
       more
     - ``ds.psync_dist_*_accepted`` and ``ds.psync_dist_*_refused`` (0 to
       4), ``ci``
     - ``ds_psync_distance``
     - ``ds_psync_distance``, once its sync points have been checked
   * - codewords with 0, 1 to 15, 16 and 17 or more symbol errors
     - ``ds.cw_errors_0`` and ``ds.cw_errors_16`` (``ci``),
       ``ds.cw_errors_1_15`` and ``ds.cw_errors_17_up`` (``full``),
       ``cg_rs_errors.cp_errors.errors_*`` (0, 1_15, 16, 17_up, ``ci``)
     - ``ds_throughput_xgpon_w32`` (16), the other downstream tests (0),
       ``ds_uncorrectable`` (1 to 15, 17 or more), ``rs_w32``, ``rs_w64``
     - ``DsChecker`` for each codeword checked, ``tb_rs_decoder``
   * - synchronizer transitions: hunt to pre-sync, pre-sync to sync,
       pre-sync to hunt, sync to hunt by loss of frame and by loss of signal
     - ``ds.sync_*`` (hunt_to_presync, presync_to_sync, presync_to_hunt,
       sync_to_hunt_lof, sync_to_hunt_los),
       ``cg_sync_transitions.cp_transition.*`` (the same but
       presync_to_hunt), all ``ci``
     - ``ds_lof_los``, ``ds_truncation_short`` (pre-sync to hunt),
       ``sync_w32``, ``sync_w64``
     - ``DsBench`` from the model's state, which the tests compare with
       ``SYNC_STATUS`` and the events, ``tb_sync`` from the unit's status
   * - SFC wraparound, forward and backward jumps
     - ``ds.sfc_wrap``, ``ds.sfc_jump_forward``, ``ds.sfc_jump_backward``,
       ``cg_psbd_frames.cp_sfc_kind.*`` (wrap, jump_forward,
       jump_backward), all ``ci``
     - ``ds_psbd``, ``ds_sfc_backward``, ``psbd_w32``, ``psbd_w64``
     - ``DsBench``, ``tb_psbd_chain``
   * - signal loss at each word of a codeword
     - ``ds.loss_w64_cw_word_*`` (0 to 7 ``ci``, 8 to 31 ``full``),
       ``ds.loss_w32_cw_word_*`` (0 to 62, ``full``),
       ``cg_ds_loss_words.cp_word.w64_word[*]`` (0 to 30) and
       ``cg_ds_loss_words.cp_word.w32_word[*]`` (0 to 61), ``ci``
     - ``ds_truncation_short`` (W = 64, words 0 to 7), ``ds_truncation``
       (W = 64), ``ds_truncation_w32`` (W = 32), ``delivery_w32``,
       ``delivery_w64``
     - ``ds_truncation`` once checked, ``tb_ds_delivery``
   * - every grant verdict with FEC on and off
     - ``us.verdict_*_fec_on`` and ``us.verdict_*_fec_off`` (ISSUED, LATE,
       OVERLAP, BAD_FRAME, BAD_PROFILE, FLUSHED), ``ci``
     - ``us_random_short_*``, ``us_boundaries_xgspon_w64``,
       ``us_flush_xgspon_w64`` (FLUSHED)
     - ``UsEnv`` for each verdict that matches the model
   * - each outcome kind
     - ``us.outcome_*`` (SENT, UNDERRUN, ABANDONED), ``ci``
     - every upstream test (SENT), ``us_payload_errors_xgspon_w64`` and
       ``us_random_short_*`` (UNDERRUN), ``us_flush_xgspon_w64``
       (ABANDONED)
     - ``UsEnv`` for each outcome that matches the model
   * - profiles 0 to the build's count, short final codewords of 1 to 57
       words and a full one, XG-PON strobe cycle at the first and last bit
     - ``us.profile_*`` (0 to 3), ``us.fec_final_*`` (1 to 57 and full),
       ``us.strobe_first_*`` and ``us.strobe_last_*`` (0 to 3),
       ``cg_us_builder_bursts.cp_profile.profile[*]`` (0 to 7),
       ``cg_us_builder_bursts.cp_final_words.words[*]`` (1 to 58),
       ``cg_us_builder_bursts.cp_first_cycle.cycle[*]`` and
       ``cg_us_builder_bursts.cp_last_cycle.cycle[*]`` (0 to 3), all ``ci``
     - ``us_random_short_*``, ``us_fec_xgpon_w32``, ``us_builder_*``
     - ``UsEnv`` for each burst sent exact to the bit, ``tb_us_burst_builder``
       for each burst sent
   * - a grant spanning a downstream frame boundary
     - ``us.frame_span``, ``ci``
     - ``us_random_short_xgpon_w32``
     - ``UsEnv`` for each burst sent exact to the bit
   * - SFC wraparound, forward and backward jumps between frames in sync
       while grants are timed from them
     - ``us.sfc_wrap``, ``us.sfc_jump_forward``, ``us.sfc_jump_backward``,
       ``full``
     - ``us_sfc_edges_*`` (all three), ``us_review_*`` (backward),
       ``probe_us_sfc_alias`` (forward)
     - ``UsEnv`` as each frame of its line arrives, from its own model of
       the synchronizer
   * - an equalization-delay change with grants pending
     - ``us.eqd_change_pending``, ``ci``
     - ``us_random_short_*``, ``us_boundaries_xgspon_w64``
     - ``UsEnv`` at the ``EQ_DELAY`` write
   * - two bursts in one transmit word
     - ``us.two_bursts_one_word``, ``ci``
     - ``us_random_short_*``, ``us_boundaries_xgspon_w64``
     - ``UsEnv`` for each transmit word that matches the model
   * - time-of-day capture done and missed
     - ``tod.capture_done``, ``tod.capture_missed``, ``ci``
     - ``tod_capture_xgspon_w64_compat``, ``tod_capture_xgpon_w32_int``
       and ``tod_sfc_edges`` (done), ``tod_sfc_edges`` (missed)
     - the time-of-day bench when the status matches the model
   * - bursts and a timestamp exact after a change to internal mode that
       keeps the slips, with the arrival offset at W or more (carry) and
       below W
     - ``us.mode_change_carry``, ``us.mode_change_no_carry``,
       ``tod.mode_change_carry``, ``tod.mode_change_no_carry``, ``full``
     - ``slip_mode_change_*`` (``us``), ``slip_tod_mode_change_*`` and
       ``onu_slip_tod_mode_change_*`` (``tod``)
     - ``slip_mode_change`` once every burst of the internal-mode lock was
       exact, ``tod_mode_change`` once the capture equals the model
   * - each reset alone in mid-traffic
     - ``reset.line_mid_traffic``, ``reset.apb_mid_traffic``, ``ci``
     - ``reset_mid_traffic``
     - ``reset_mid_traffic`` once each round has been checked
   * - framing sublayer: HEC outcome of the HLend, of an allocation
       structure and of an XGEM header, with 0, 1 or 2 bits corrected or
       the structure refused (3)
     - ``xgtc.hec_hlend_flips_*``, ``xgtc.hec_alloc_flips_*`` and
       ``xgtc.hec_xgem_flips_*`` (0 to 3), ``ci``
     - ``onu_hec_fields_xgspon_w64`` (all), ``onu_ds_hec_xgspon_w64``,
       ``onu_ds_random_xgspon_w64``
     - ``OnuBench`` for each frame that the model predicts, from the
       structures delivered outside uncorrectable codewords
   * - framing sublayer: bursts of 1, 2, 3 to 7 and 8 or more allocations,
       and a chained allocation with no open burst
     - ``xgtc.burst_allocs_*`` (1, 2, 3_7, 8_up), ``xgtc.chain_orphan``,
       ``ci``
     - ``onu_bwmap_max_xgspon_w64`` (1, 2, 8 or more, orphan),
       ``onu_ds_random_xgspon_w64`` (3 to 7)
     - ``OnuBench`` for each map of a predicted frame, over the structures
       of the ONU's Alloc-IDs
   * - framing sublayer: an answer whose last fragment fills the budget
       exactly, one that leaves 4 or 8 bytes, an SDU larger than what is
       left (cut by the source and resumed), a fragment that breaks the
       budget (cut by the framer), and an SDU across 3 or more allocations
     - ``xgtc.frag_*`` (exact, leave_4, leave_8, larger, budget_cut),
       ``xgtc.sdu_across_3_allocs``, ``ci``
     - ``onu_us_fragments_*`` (by their shape), ``onu_us_budget_cut_xgspon_w64``
     - ``OnuUsEnv`` for each packet compared with the packet predictor, from
       the source's answers
   * - framing sublayer: PLOAM receive FIFO full, overflowed and read while
       empty, PLOAM transmit FIFO full and empty at a PLOAMu grant,
       descriptor FIFO full and allocation queue full
     - ``xgtc.ploam_rx_full``, ``xgtc.ploam_rx_overflow``,
       ``xgtc.ploam_rx_empty_read``, ``xgtc.ploam_tx_full_at_ploamu``,
       ``xgtc.ploam_tx_empty_at_ploamu``, ``xgtc.descriptor_fifo_full``,
       ``xgtc.alloc_queue_full``, ``ci``
     - ``onu_ploam_xgspon_w64`` (receive), ``onu_ds_random_xgspon_w64``
       (empty read), ``onu_us_ploam_xgspon_w64`` (transmit),
       ``onu_bwmap_max_xgspon_w64`` (descriptors, queue)
     - ``OnuBench`` for each predicted frame (the model's drops and the
       messages it holds) and for each status read that finds the receive
       FIFO empty as the model does, ``OnuUsEnv`` for each PLOAMu packet
   * - framing sublayer: loss of XGEM delineation by an uncorrectable
       header, by a header with a byte from an uncorrectable codeword and
       by a PLI past the payload
     - ``xgtc.loss_hec``, ``xgtc.loss_errored``, ``xgtc.loss_pli``, ``ci``
     - ``onu_ds_hec_xgspon_w64``
     - ``OnuBench`` for each predicted frame
   * - framing sublayer: each verdict and outcome that the framer receives
     - ``xgtc.verdict_*`` (issued, late, overlap, bad_frame, bad_profile,
       flushed), ``xgtc.outcome_*`` (sent, underrun, abandoned), ``ci``
     - ``onu_us_rejects_xgspon_w64`` (ISSUED, SENT and every rejection but
       FLUSHED), ``onu_us_flush_underrun_xgspon_w64`` (FLUSHED, UNDERRUN,
       ABANDONED)
     - ``OnuBench`` and ``OnuUsEnv`` for each response on the link between
       ``hbl_xgtc`` and the PHY
   * - framing sublayer: XGEM decryption, the key index and key type of
       every frame at the stage, the slots used, each drop cause, a commit
       in the cycle of a first beat, block starts with a full and a partly
       kept beat, a decrypted beat that keeps no byte, a truncated decrypted
       frame that ends in such a beat, and a line reset with a packet
       entering the stage
     - ``xgtc.key_index_*_type_*`` (0 to 3; none, unicast, broadcast,
       reserved), ``xgtc.decrypt_slot_*`` (0 to 3), ``xgtc.drop_key_*``
       (reserved, invalid, type_none, type_reserved, type_or),
       ``xgtc.key_commit_at_first_beat``, ``xgtc.block_start_w*_*`` (w32
       and w64, full and partial), ``xgtc.decrypt_keep0_beat``,
       ``xgtc.decrypt_truncated_keep0``, ``xgtc.decrypt_reset_in_stage``,
       all ``ci``
     - ``onu_decrypt_random_*`` and ``onu_decrypt_drops_*`` (key index and
       type, slots, drops), ``onu_decrypt_line_rate_*`` and
       ``onu_decrypt_keys_*`` (slots, commit at a first beat),
       ``onu_decrypt_pli_*`` and ``onu_decrypt_long_*`` (block starts),
       ``onu_decrypt_pli_*`` and ``onu_decrypt_line_rate_*`` (beat that
       keeps no byte), ``onu_decrypt_pli_xgpon_w32`` and
       ``onu_decrypt_pli_xgpon_w64`` (truncated frame ending in it),
       ``onu_decrypt_resets_*`` (line reset)
     - ``OnuBench`` for each frame that the model predicts (key index and
       type, drops for the key type), from the port's counts at a line
       reset and at the end (slots, drops for key index 3 and for a slot
       not valid), and for each packet of key index 1 or 2 at the port
       (block starts, beats that keep no byte), ``onu_decrypt_line_rate``
       and ``onu_decrypt_keys`` once the stage's latency is pinned (commit
       at a first beat), the decryption tests' bench for each packet of key
       index 1 or 2 whose last beat keeps no byte and whose frame has a
       payload (truncated frame) and at a line reset while a packet enters
       the stage's input (line reset)

The tests named for the decryption bins are those whose stimulus is written
to reach them. The coverage record of ``make ci`` checks every one of them.

The strobe cycle of a bit is the line cycle of the four-cycle strobe period
in which the bit would leave if the gearbox took one word a cycle, counted
from the strobe phase.

Three bins are counted more narrowly than their row. The synchronizer
bench never drops a candidate in pre-sync, so pre-sync to hunt is counted by
the harness alone (``ds.sync_presync_to_hunt``). The harness counts codewords with 1 to
15 and with 17 or more errors in ``ds_uncorrectable``, which is not in the
CI set, so those two bins have scope ``full`` and the CI set counts them in
the RS decoder bench.

Lines that no test can reach are excluded in the RTL between
``verilator coverage_off`` and ``verilator coverage_on`` pragmas, under a
comment that gives the reason:

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Reason
   * - ``hbl_hec_decoder.sv``
     - 53-97
     - constant-table functions, run at elaboration only
   * - ``hbl_rs_syndrome.sv``
     - 27-37
     - constant-table function, run at elaboration only
   * - ``hbl_rs_correct.sv``
     - 51-81
     - constant-table functions, run at elaboration only
   * - ``hbl_rs_encoder.sv``
     - 34-63
     - generator and fold-table functions, run at elaboration only
   * - ``hbl_regs_apb.sv``
     - 271-274
     - default arm of the handshake state machine, reached only from the
       unused fourth encoding
   * - ``hbl_regs_profiles.sv``
     - 84, 112
     - default arms of the field decode, as fields 5 to 7 of a profile are
       not registers and never decoded
   * - ``hbl_xgtc_ds_parse.sv``
     - 53-65
     - constant-table function, run at elaboration only
   * - ``hbl_xgtc_bwmap.sv``
     - 76-88
     - constant-table function, run at elaboration only
   * - ``hbl_xgem_rx_delineate.sv``
     - 89-100
     - constant-table function, run at elaboration only
   * - ``hbl_xgtc_us_framer_pkg.sv``
     - 55-66
     - mask-table function, run at elaboration only
   * - ``hbl_aes128.sv``
     - 28-36
     - round-constant function, run at elaboration only

The new RTL excludes only its elaboration-only functions. On the RTL of
release 1.1 before the PON-mode rules, the CI set left six of its points
without a hit, and the figures have not been measured again since. Three are the default arms
of the state machines of ``hbl_xgem_tx.sv`` and ``hbl_xgtc_us_framer.sv``
(two), which no state reaches because the four encodings of each state
register are all named. Two are the zero arms of the PLOAM transmit and
default window reads in ``hbl_xgtc_regs_line.sv``, which the window decode
already keeps to the twelve message words. The last is the commit of the
allocation queue (``hbl_xgtc_bwmap_fifo.sv``) at an edge with no write,
which neither the unit testbench nor ``onu_us_budget_cut_xgspon_w64``
produced and which was not analysed further.

``cover_regs_clamps`` writes every clamped line-domain field at its limit,
one past it and at the far end of its encoding, and reads each back against
the register model. Verilator counts no hit for a function branch that ends
in ``return``, so the clamp branches of ``hbl_regs_line.sv`` stay uncounted,
although this test shows their results. The burst-builder benches send one
packet longer than the received-word count can hold (2^17 words), which
must still be reported as a length mismatch.
