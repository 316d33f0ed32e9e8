Test plan
=========

Expected values come from the C++ transaction-level model in ``dv/model/``,
written from ``doc/interface.rst``, or from an independent implementation
(reedsolo for the RS code, galois for BCH(63,51), NumPy for the keystream).
The model itself is checked against those three by ``model_checks``. The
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
     - ``ds_lock_offsets``, ``sync_w32``, ``sync_w64``
   * - PSync distance 0 to 4, exactly the distance accepted, one more refused
     - ``ds_psync_distance``
   * - three decoys per frame, lock at the second true PSync
     - ``ds_decoys``
   * - higher decoy density over 200 frames, no false lock
     - ``ds_decoys_dense``
   * - loss of frame after ``loss_count`` missing PSyncs, loss of signal from
       ``rx_sd`` and from a transition-free run, relock
     - ``ds_lof_los``
   * - SFC and PON-ID with 0 to 3 flipped bits, SFC wraparound and jump, no
       jump after a discarded frame (DR-6)
     - ``ds_psbd``, ``hec``, ``psbd_w32``, ``psbd_w64``
   * - 16 symbol errors in every codeword of 20 frames, delivered complete
     - ``ds_throughput``
   * - 17 to 32 errors, flagged and unaltered, counters through snapshots
     - ``ds_uncorrectable``, ``rs_w32``, ``rs_w64``
   * - syndromes made by 32 and by 17 errors that a root count alone passes
       (SR-5)
     - ``rs_w32``, ``rs_w64``
   * - signal loss at every word of a codeword, truncation (DR-3)
     - ``ds_truncation``, ``delivery_w32``, ``delivery_w64``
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
       steps between captures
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

Unit testbenches and proofs
---------------------------

The grant scheduler, the burst builder, the RS(248,232) encoder, the
time-of-day unit, the RAM wrapper (flop, one-bank and multi-bank forms) and
the statistics unit (up to the bit-error count saturation) have unit
testbenches: ``us_sched_*``, ``us_builder_*``, ``rs_encoder_*``, ``tod_*``,
``ram`` and ``stats_*``. The scheduler and builder benches also run the
parameter-range builds (4 grants with no delay and 2 profiles, 64 grants
with four frames and 8 profiles). ``make formal`` proves the frame
synchronizer's hysteresis by k-induction at both widths, and the grant
scheduler's ordering, queue room and bounded issue in the smallest build
(four grants), and the same properties run as assertions in the simulator
(``dv/formal/README.rst``).

Coverage
--------

Line and branch coverage of ``rtl/`` is measured by Verilator
(``--coverage-line``). The option makes a run two to three times slower, so
``make ci`` makes the Verilator run of every unit testbench and of the
top-level tests named in ``dv/tests_coverage.list`` with it, in the folder
``build/cov`` and in place of the run without it, and the record
``coverage.result`` merges their data and
passes when lines and branches of ``rtl/`` each reach 90 %. A run without
data, or with data older than the run, fails the record. ``make test
COVERAGE=1`` builds every Verilator run of the list with coverage instead,
and ``make coverage`` does that in its own folder and leaves annotated
sources there. The simulator measures no coverage.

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
     - 217-220
     - default arm of the handshake state machine, reached only from the
       unused fourth encoding
   * - ``hbl_regs_profiles.sv``
     - 84, 112
     - default arms of the field decode, as fields 5 to 7 of a profile are
       not registers and never decoded

``cover_regs_clamps`` writes every clamped line-domain field at its limit,
one past it and at the far end of its encoding, and reads each back against
the register model. Verilator counts no hit for a function branch that ends
in ``return``, so the clamp branches of ``hbl_regs_line.sv`` stay uncounted,
although this test shows their results. The burst-builder benches send one
packet longer than the received-word count can hold (2^17 words), which
must still be reported as a length mismatch.
