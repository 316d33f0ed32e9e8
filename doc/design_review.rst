Design review
=============

The plan was reviewed before design work by reviewers who took no part in it
and worked concrete cases through it. A second review of the plan added five
cases. Each row gives the failing case, its severity, the fix taken, and the
test or run that covers it. Tests are named as in ``dv/tests.list``, where
``*`` in a name stands for any part of an entry's name, and runs by their
make target. A row whose test does not exist yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - high
     - The equalization delay was read when a grant reached the queue head
       instead of at its frame's PSBd, so lowering it mid-frame timed old
       grants with the new delay and could split one map across two delays.
     - Each frame-time table entry stores its frame's upstream start, taken
       with the delay latched at that PSBd, and every grant is timed from
       its own entry.
     - ``us_eqd_change_*`` (four builds) and ``range_max_us_eqd_change``,
       which step the delay up and down between frames at four delay frames
       with grants of the frames on both sides queued and check every burst
       to the bit, and ``us_random_*``.
   * - DR-2
     - high
     - The payload stream had no delimiter per grant, so one rejected,
       flushed or underrun grant shifted the payload of every later burst.
     - One TLAST-delimited packet per grant, each sent or discarded exactly
       once, with a length mismatch flagged.
     - ``us_payload_errors_*`` (underrun, long and abandoned packets),
       ``us_rejected_between_*`` (rejected), ``us_flush_*`` (flushed) and
       ``us_underrun_*``, each later burst checked bit for bit.
   * - DR-3
     - high
     - The truncate mark travelled with the codeword in which the signal was
       lost and reached delivery after the previous codeword had left without
       TLAST.
     - Loss reaches delivery on a side path around the decoder, naming the
       number of complete codewords, and arrives inside the decode latency.
     - ``ds_truncation``, ``ds_truncation_w32``,
       ``ds_truncation_xgspon_w32`` and ``ds_truncation_xgpon_w64`` (signal
       loss at every word of a codeword), and ``delivery_w32`` and
       ``delivery_w64``.
   * - DR-4
     - medium
     - A profile bank commit between the head check and the burst lengthened
       a checked burst into the next burst's laser lead.
     - Each grant records the bank it was checked with. A commit applies to
       later head checks and reads as pending while a referenced bank is in
       use.
     - ``us_profile_commit_*`` and the burst builder testbench
       ``us_builder_*`` (both banks).
   * - DR-5
     - medium
     - Bursts were answered at hand-over, so a later loss of signal or
       underrun could not be reported or was reported twice.
     - A grant's outcome is reported once it is final, in queue order.
     - Every top-level upstream test checks one verdict and at most one
       outcome per grant, in order. ``us_loss_xgspon_w64``,
       ``us_loss_xgpon_w32`` and ``us_loss_frame_*`` cover loss of sync
       during a burst. ``make formal`` proves the verdict and outcome order
       of the grant scheduler in two small configurations.
   * - DR-6
     - medium
     - The SFC prediction followed the last accepted SFC, so one discarded
       frame gave a false jump on the next, and a time capture programmed on
       a discarded superframe was silently lost.
     - The prediction advances once per frame in sync, accepted or not, and
       restarts at the first valid SFC after sync. A missed capture is
       reported.
     - ``ds_psbd`` (three-flip SFC followed by valid frames, wraparound,
       real jump), ``ds_sfc_backward`` (backward jump), and
       ``tod_sfc_edges`` and ``tod_sfc_edges_w32_compat`` (a capture
       programmed on a discarded superframe).
   * - DR-7
     - high
     - With a payload stream of W bits, every source gap during a burst had
       to be covered by prefetch, about 124 kbit for a full-frame grant.
     - The payload stream is 2W bits wide, so the source refills at twice
       the line rate.
     - ``us_duty_*`` (source gaps at the stated minimum over long and
       back-to-back bursts, and below it), ``us_builder_*`` and
       ``us_random_*``.
   * - DR-8
     - medium
     - The decoder's delay buffer did not fit a 128-row macro at W = 32, and
       sideband made rows wider than 64 bits at W = 64.
     - The buffer holds data only, two 32-bit words share a row, and the
       sideband is regenerated.
     - ``rs_w32`` and ``rs_w64``, which run the RS decoder with the
       macro's simulation model, and ``make synth``.
   * - DR-9
     - medium
     - Two bursts less than a word apart need one transmit word holding the
       tail of one and the head of the next.
     - The output stage shifts tail and head separately and merges them
       under bit masks.
     - ``us_two_per_word_*`` (every relative bit position, four builds)
       and ``us_builder_*``.
   * - DR-10
     - medium
     - Four candidates could all be taken by decoys, delaying sync past the
       second PSync.
     - The specification bounds the guarantee at three decoys per frame and
       states that more decoys can delay lock but never cause a false one.
     - ``ds_decoys_xgpon_w32``, ``ds_decoys_xgpon_w64``,
       ``ds_decoys_xgspon_w32`` and ``ds_decoys_xgspon_w64`` (three decoys
       per frame), and ``ds_decoys_dense*`` at the four builds (200 frames
       with four to eight decoys each).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR-1
     - high
     - A grant for a frame received before a loss of signal arrives after
       the queue flush, finds its frame still in the frame-time table, and
       turns the laser on during hunt.
     - Loss of frame or signal invalidates the timing of every earlier
       frame, such a grant is rejected as BAD_FRAME, and transmit enable
       stays low until sync is declared again. The rule is in the
       specification.
     - ``us_loss_xgspon_w64``, ``us_loss_xgpon_w32``, ``us_loss_frame_*``
       and ``us_flush_*`` (a grant for a frame received before the loss).
   * - SR-2
     - high
     - A rejected grant's packet sits between two valid grants' packets on
       the payload stream, and consuming it late starves the valid burst
       behind it.
     - Each grant gets an ISSUED or rejection verdict when checked at the
       head, and the source sends packets for issued grants only. The rule
       is in the specification.
     - ``us_rejected_between_*`` (a rejected 60,000-byte grant between two
       bursts 1 µs apart).
   * - SR-3
     - high
     - When the recovered clock stops, a line-domain APB access waits
       forever and transmit enable can stay high.
     - APB accesses time out after 64 ``pclk`` cycles with PSLVERR and a
       pending status. Forcing transmit enable low from the APB domain is
       specified for the upstream path.
     - ``line_clock_stop``, ``us_clock_stop_*`` and ``regs``. The harness
       samples ``tx_en`` at line clock edges only, so ``us_clock_stop_*``
       checks the force through ``CDC_STATUS.line_stopped`` and ``tx_en``
       at every edge after the restart.
   * - SR-4
     - medium
     - After a line reset, the source carries on with a half-sent packet,
       and the payload stream stays behind the grants.
     - A line reset cancels every outstanding grant and packet without a
       response. ``line_active`` reports the reset, and the source restarts
       with a new packet.
     - ``us_line_reset_*`` (cancelled grants get no response,
       ``line_active`` low in the reset and high after it, and a grant, a
       payload beat and an access in the first cycle after the reset).
   * - SR-5
     - high
     - Syndromes with S0 = 1 and all others 0, made by 32 errors, give a
       locator of degree 0 with no roots, so an uncorrectable codeword
       passed as clean. With 17 such errors, 15 good symbols were altered.
     - The key-equation unit outputs its register length, and a codeword is
       correctable only when that length, the locator degree and the root
       count are equal and at most 16.
     - The constructed-syndrome cases of ``rs_w32`` and ``rs_w64`` (32 and
       17 errors).

Review of the upstream and time-of-day specification
----------------------------------------------------

The specification of the upstream path and the time of day added rules to
the plan (the verdict edge, the payload deadline, eight held bursts, the
minimum burst spacing). It was reviewed in the same way before its RTL was
integrated, and the text was changed for each case below.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - UR-1
     - high
     - A payload source meeting a duty rule counted in beats underran: with
       13-word packets ending in an empty TLAST beat, five beats per 8-edge
       burst at half duty lost two edges a burst, and the 24th burst of a
       train underran.
     - The source rule counts words, at least 8 x 2W/32 words in every 16
       cycles with ``s_axis_tready`` high.
     - ``us_duty_*`` (13-word packet train).
   * - UR-2
     - high
     - After a 10 µs stop of the line clock, the time base had lost about
       1,555 edges, and every held burst and queued grant went out 99,500
       upstream bits late until loss of frame, three frames later.
     - A detected stop is taken as loss of signal when the clock resumes,
       which flushes the upstream path and drops the frame timing, and a
       sticky ``CDC_STATUS.stopped`` bit records it.
     - ``us_clock_stop_*`` and ``line_clock_stop``.
   * - UR-3
     - high
     - An APB reset during a stop of the line clock lifted the APB-side force
       on ``tx_en`` and left the laser on while ``presetn`` was low.
     - The stop detector is reset by the line reset only.
     - ``line_clock_stop`` and ``regs`` (APB reset during a stop).
   * - UR-4
     - high
     - Four milliseconds after the last burst p, the modular comparison with
       u1(p) wrapped in the 2^26 time base and every grant was rejected as
       OVERLAP for 3.4 ms.
     - The block forgets p once its window has ended. This is equivalent to
       the specification's rule, because a grant that is not LATE starts
       more than 4,096 bits after that.
     - ``us_review_idle_xgspon_w64`` (an idle period past 2^25 upstream
       bits).
   * - UR-5
     - medium
     - With one valid grant and seven rejected ones repeating, a verdict was
       due at every edge and no outcome could ever be given.
     - An outcome that has waited 8 edges takes the port. The check edge
       c(k) is defined as the first edge free of an outcome.
     - ``us_sched_xgspon_w64`` and ``us_sched_xgpon_w32`` (an outcome due
       at the edge of a verdict, and an outcome forced onto the port after
       8 edges of a run of 30 verdicts, which only a queue of 30 or more
       grants can hold).
   * - UR-6
     - medium
     - After a backward SFC jump the frame table held one SFC low byte
       twice, and a grant for the new frame was timed from the old one.
     - A new entry removes an older one with the same low byte, and a frame
       that fails HEC still takes a slot.
     - ``us_review_cases_*`` (a backward SFC jump with grants pending).
   * - UR-7
     - medium
     - A change of the XG-PON strobe phase mid-burst asked for ``tx_en`` 0 on
       a word the block had already presented.
     - The first word of the new phase is the old one's, then ``tx_en`` is 0
       for four strobes and the held bursts are abandoned.
     - ``us_builder_xgpon_w32`` and ``us_builder_range_min``, the XG-PON
       builds of the burst builder testbench (phase changes idle and
       mid-burst).
   * - UR-8
     - medium
     - OVERLAP with the lag in force at the check let a grant through whose
       window overlapped the previous one after a lag write.
     - The check uses the lag recorded for the previous burst.
     - ``us_review_cases_*`` (lag lowered between two grants).

Review of the upstream and time-of-day RTL
------------------------------------------

A designer who had not written them read the upstream units and the time of
day against the specification, and top-level tests written from the
specification alone probed their corners. The RTL rows were fixed; the
last three rows were faults of the testbench and the model.

.. list-table::
   :header-rows: 1

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - CR-1
     - high
     - Signal lost 4 to 11 edges after a PSync, while the frame's PSBd was
       still being decoded: the frame entered the table after the loss had
       cleared it, a grant for it was ISSUED and ``tx_en`` rose with the line
       in hunt.
     - Only frame tags whose PSync was marked since the last loss are taken
       into the table.
     - ``us_loss_in_decode_k4``, ``us_loss_in_decode_k8`` and
       ``us_loss_in_decode_w32_k10`` (4, 8 and 10 edges after the PSync).
   * - CR-2
     - medium
     - A grant that passed its checks left ``grant_rsp`` free at its check
       edge, an outcome took it, and the next edge (where the grant was LATE)
       was its check edge by the port's definition, but the grant was issued.
     - An outcome is held back at the check edge of a grant that passes, as
       at a verdict.
     - ``probe_us_queue_refill``, ``probe_us_queue_refill_w32`` and
       ``us_sched_*`` (any outcome at a check edge fails it).
   * - CR-3
     - low
     - The time of day carried two seconds when a step and the nanoseconds
       were both near 10^9, which the step limit of 999,999,000 rules out.
       The path lay on the worst timing path of the design.
     - The path is removed, and an assertion holds the unit's step input to
       the limit.
     - ``tod_w32``, ``tod_w64``, ``probe_tod_steps`` and
       ``probe_tod_steps_w32``.
   * - CR-4
     - low
     - Three assertions checked nothing: the outcome patience read stamps
       that wrap at 16, the event kinds were exclusive by construction, and
       the outcome order compared grant numbers that wrap after 64
       rejections between two issues (found by the proof's simulator run).
     - Wide stamps for the patience check, events tied to their responses,
       and outcomes checked by issue number.
     - Every upstream test, ``make formal``.
   * - CR-5
     - low
     - ``grant_rsp`` is driven through a multiplexer from the builder's room,
       not from a register.
     - None. Registering it would move the ISSUED verdict one edge after the
       burst handshake, a change of the specified timing. The path meets
       timing with the port budget of the constraints.
     - ``make synth``, ``make pnr``.
   * - CR-6
     - low
     - The harness switched its expected profile bank only after reading
       ``PROFILE_BANK`` back, so grants checked during that read were
       expected on the old bank.
     - The bank switches when the commit's access ends.
     - ``probe_us_commit_edges`` and ``probe_us_commit_edges_w32``.
   * - CR-7
     - low
     - The time-of-day model never compared a frame whose SFC was decoded
       after an arm that started after its PSync, which the specification
       allows, and took arm and disarm in one write as an arm.
     - The model keeps both outcomes inside the window, and arm with disarm
       leaves the capture disarmed.
     - ``probe_tod_capture_now`` and ``probe_tod_capture_now_w32`` (arm
       sweep and nine loss distances).

Findings of the closure work
----------------------------

These cases were found while the block was closed for release, by tests
written from the specification, by the proofs and by planted faults.

.. list-table::
   :header-rows: 1

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - VF-1
     - high
     - In compatibility mode, with a deserializer whose latency repeats every
       W slips, the slips of a lock that took the slip count past a multiple
       of W delivered the next PSync one word late, and sync came at the
       third PSync. The testbench's deserializer dropped a bit at each slip,
       which hid the case and put burst timing and timestamps a word off
       after W slips.
     - The specification states the deserializer's latency at a slip. The
       frame synchronizer holds its frame count for one word at a slip load
       whose slips pass a multiple of W.
     - ``ds_lock_offsets_*_compat``, ``probe_sync_compat_*``,
       ``slip_us_timing_*``, ``slip_tod_capture_*``, ``sync_w32`` and
       ``sync_w64`` (``test_compat_wrap``), ``make formal``
       (``compat_due``).
   * - VF-2
     - medium
     - Two grant-scheduler proof tasks timed out under CI load, and two more
       came close to the limit.
     - The scheduler keeps one pair of held issue times. Its setting samples
       and time keys are taken without reset, as no grant reaches the check
       stage within three edges of reset. The invariants are proved in five
       tasks a configuration, each table entry's times in a task of its own.
     - ``make formal`` (ten grant tasks in two configurations).
   * - VF-3
     - low
     - Planted faults in the statistics snapshot of the scheduler's counters
       and in the frame table's clear survived the scheduler testbench, which
       takes its snapshot after traffic has stopped and never clears the
       table between a frame's PSync mark and its PSBd result.
     - None in the design. Two testbenches cover the cases.
     - ``us_counters``, ``us_frame_table``, ``make mutants`` (M72, M75).
   * - VF-4
     - low
     - At W = 32, in sync, ``rx_sd`` falls in the third and last word of an
       expected PSync at a bit offset other than 0. The frame synchronizer
       looked for a loss one word ahead of its decision word, so it judged
       the PSync missing and counted it (``PSYNC_MISSED`` and its event)
       before it entered hunt. The second word of a PSync at offset 0 was
       counted the same way. At W = 64 a PSync spans two words and was not
       counted. Release 1.0 shipped with the case as a known issue.
     - Fixed in release 1.0.1. The aligner hands over the signal detect and
       the flat flag of the word one past the last word a PSync can reach,
       and the synchronizer shifts its loss flag down one register a word,
       so every loss flag in its decision is a register. A PSync that reaches
       a lost word is not judged and starts no frame, and sync ends at the
       next word, which is lost.
     - ``ds_los_at_psync_w32``, ``ds_los_at_psync``, ``sync_w32`` and
       ``sync_w64`` (``test_psync_loss``, each word of the PSync at offset 0
       and at another offset), ``make formal`` (``psync_loss_not_missed``).
   * - VF-5
     - low
     - In ``range_min``, whose PSync distance is at most 0, ``SYNC_CTRL``
       read 0x00003100 after a reset, where the register map gave
       0x00003120 at every build.
     - The specification now resets ``psync_dist`` to the build maximum where
       that is below 2, as a write is limited, and the register model
       follows it.
     - ``regs_random_range_min``, ``regs_profiles_range_min``.

Review of the layout constraints
--------------------------------

The constraints of the whole-block layout were read against the reset and
clock-crossing design of the register block and the top.

.. list-table::
   :header-rows: 1

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - LR-1
     - high
     - The asynchronous set and clear pins were left untimed in the layout as
       well as in synthesis, so a buffered reset tree that released some
       registers one line cycle after their neighbours (a recovery miss at
       WC) or inside their hold window (a removal miss at BC) still passed.
     - Only synthesis reads that exception. After placement the recovery and
       removal of every pin driven by the synchronized line and APB resets
       are timed at both corners. Only the stages of the reset synchronizers
       stay untimed, because their resets are asserted asynchronously and
       released through the stages themselves.
     - ``make pnr`` (record lines ``reset_ps`` and ``reset_registers``, which
       fail the build when a register outside the synchronizers lacks a
       recovery or removal check at either corner, or when the stages found
       are not those of every synchronizer; reports
       ``pnr_resets_WC_max.txt`` to ``pnr_resets_BC_min.txt``,
       ``pnr_resets_untimed.txt`` and ``pnr_resets_synchronizers.txt``).
   * - LR-2
     - medium
     - Declaring the two clocks asynchronous left the held request bus, the
       held response bus into ``prdata`` and every synchronizer input with
       no bound, so the router could stretch the request bus past the two
       line edges in which the handshake lets it settle.
     - Each direction gets a data-path-only maximum delay of one line
       period, and the response bus into ``prdata`` one APB period. Hold is
       not checked across the clocks, and the clock-stop force into
       ``tx_en`` stays a false path.
     - ``make pnr`` (record line ``crossing_ps``, report
       ``pnr_crossings_WC.txt`` and ``pnr_crossings_BC.txt``).

Review of the framing sublayer plan
-----------------------------------

The plan of the framing sublayer (``hbl_xgtc`` in the subsystem top
``hbl_onu``) was reviewed in the same way before its RTL was written, and
the plan was changed for each case below. FS-6 and FS-7 were found after the
RTL was written, and their fixes changed the RTL, the model and the tests as
well.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - FS-1
     - high
     - One fragment request per XGEM frame made the requests serial,
       because each maximum depended on the previous answer. XGS-PON at
       W = 64 with 4-byte SDUs and a source answering in one cycle gave 6
       bytes a cycle against 7.48 drained, so a 10,000-word grant fell
       7.9 KB short and underran at any issue lead.
     - One request per allocation with its byte budget, several in flight,
       for issued grants only. The source answers with the occupancy and
       back-to-back fragments within the budget, each with its descriptor
       on its first beat.
     - ``onu_us_line_rate_*`` (the four builds, and
       ``onu_us_line_rate_chain_xgspon_w64`` with eight allocations a
       burst): back-to-back 1- to 8-byte SDUs fill
       full-frame grants with the source at 40 cycles, no UNDERRUN, every
       SDU rebuilt. ``onu_us_line_rate_below_xgspon_w64`` runs one step
       below the stated ``ISSUE_LEAD``. The framer's own rate is measured
       by ``xgtc_us_*``.
   * - FS-2
     - high
     - StartTime marks the XGTC burst and the PSBu goes out before it, but
       the descriptor's start marked the first preamble bit. With three
       preamble and delimiter blocks every burst went out 6 words late into
       the next ONU's window, and StartTime below 6 could not be expressed.
     - The grant descriptor gained ``start_ref``. With it set the first bit
       after the delimiter is at the start, and u0 moves back by the PSBu
       of the bank in force at the check, before the frame start if need
       be. The bandwidth map always sets it.
     - ``onu_start_ref_*`` (StartTime 0, 1 and near the frame end with 0,
       1, 2 and 255 repeats, and random repeats), ``us_start_ref_*`` and
       ``us_start_ref_random_*`` at the four builds, ``us_sched_*`` for
       both reference values, the grant scheduler's proofs with the bit
       free. Release 1.0's tests run with the bit at 0 unchanged.
   * - FS-3
     - high
     - The random delay was added to StartTime before the seed was formed,
       so a serial-number response was scrambled with a seed the OLT could
       not know (127 draws in 128 failed). A delay could also push the
       start past the upstream frame, where the PHY rejects it.
     - The seed keeps the StartTime of the map. The delay is drawn between
       0 and the smaller of the range and the room left in the frame. FS-7
       replaces the draw and this clamp, and the seed rule stands.
     - ``onu_random_delay_*`` (StartTime 0, mid frame and 9,719 under
       committed delays from 0 to the largest): every response sent,
       descrambled with the seed of the received StartTime, and ``xgtc_bwmap_*``
       against the unit bench's own reference. The draw and its clamp are gone
       since FS-7.
   * - FS-4
     - high
     - An XGEM header in an uncorrectable codeword decodes as valid about
       one time in four with a wrong PLI. Delineation then followed it into
       clean payload, where a false header could match an enabled port and
       be delivered with errored 0.
     - A header with any byte from an uncorrectable codeword ends
       delineation for the rest of the frame and is counted, as an
       uncorrectable header is.
     - ``onu_ds_hec_*`` (headers in uncorrectable codewords, random and with
       a valid HEC: no later frame of that XGTC frame delivered, the count
       raised, delineation back at the next frame) and ``xgem_rx_*``.
   * - FS-5
     - medium
     - The allocation queue held D + 1 frames of allocations, but a list
       lives until its packet is built. At the largest delay a long burst
       of frame n was still being fetched when the map of frame n + 5
       arrived, so 352 entries were needed against 320 and a burst the PHY
       would have taken was dropped.
     - The queue holds ``max_allocs`` x (D + 2) allocations, and a list is
       freed once its packet is built.
     - ``onu_us_eqd_max_*``: the delay raised to its largest under traffic,
       every map holding ``max_allocs`` allocations for the ONU with a long
       final burst, nothing dropped and every burst sent.
       ``onu_bwmap_max_*`` fills the queue and the descriptor FIFO and
       checks the drops.
   * - FS-6
     - high
     - XGS-PON took every framing rule of XG-PON. StartTime and GrantSize
       were read as words where G.9807.1 Annex C counts 16-byte blocks, so
       each burst started at a quarter of its place and carried a quarter
       of its grant. XGEM payloads were padded to 4 bytes where XGS-PON
       pads to 8, so after the first frame whose PLI is 1 to 4 modulo 8
       the ONU and the OLT looked for the next header 4 bytes apart. The
       downstream FS trailer was read as payload, so a PLI that reached it
       was accepted.
     - The rules that differ by mode are kept in one table of the
       specification (PON modes) and in ``hbl_xgtc_pkg``: the map unit U
       (1 or 4 words), the XGEM alignment A (4 or 8 bytes, padded with
       0x55), the payload end before the FS trailer, the budget rounded
       down to A with the DBRu remainder sent as zeros, and the idle fill
       down to one frame of PLI 0.
     - ``onu_ds_align_*`` (XGEM frames of every PLI modulo 8 back to back,
       with padding and trailer of random values, so that each header is
       found only by the mode's padding rule), ``onu_ds_tail_*`` (a last
       header in the 8 bytes before the payload end, a frame padded up to
       it, PLIs that reach word 33,858 and far past it), and
       ``onu_us_grant_edges_*`` (StartTime 0, 1 and 9,719, GrantSize 1 with
       and without DBRu, 2, the largest whose burst the PHY accepts and one
       past it as BAD_FRAME, the idle frame of PLI 0 and the 4 zero bytes
       of XGS-PON, a whole-frame allocation of idle frames), at the four
       builds, each packet compared with the model's. ``onu_us_fragments_*``
       pads every fragment length. The unit testbenches ``xgtc_parse_*``,
       ``xgem_rx_*``, ``xgtc_bwmap_*`` and ``xgtc_us_*`` run both modes, and
       ``make formal`` proves delineation at both alignments.
   * - FS-7
     - high
     - The delay of a serial-number response was drawn by the block, so
       software could not report it in the Random_delay field of the
       Serial_Number_ONU message, and a default message written between a
       burst's close and its PLOAMu could report another delay. The clamp
       to the room left in the frame gave little or no delay to responses
       near the frame end, where two ONUs answering the same grant then
       collided.
     - Software chooses the delay and commits it with the default message
       as one serial-number pair, into the bank not in force, refused while
       that bank is still referenced. A burst takes the pair in force when
       it closes and holds its bank until its PLOAMu is built or its list is
       dropped. The delay is never clamped, and the PHY accepts a start up
       to the largest delay (48 µs) past the frame. This replaces the
       generator and the clamp of FS-3.
     - ``onu_random_delay_*`` (each response at exactly its committed
       delay, with the default message of its bank and descrambled with the
       received StartTime, a pair used again, a commit between two grants
       and a refused commit; ``_wide``: the delay that puts a response on the
       PHY's last accepted start), ``onu_bwmap_pair_*`` (a commit refused
       while a PLOAMu burst holds the other bank, the bank freed when the
       held lists are dropped, ``SN_PAIR`` and ``PLOAM_DEFAULT``\ k against
       the model, the largest delay added in full at the frame end),
       ``us_start_ref_limits_*`` (starts at F - 1, F, F + D - 1 and F + D
       with each start reference), ``us_sched_*`` at the start limits,
       ``xgtc_us_*`` (the pair banks, commits taken and refused, a commit in
       the cycle of a hold) and the grant scheduler's proofs
       (``p_start_limit``, ``p_held_limit``).

Findings of the release review
------------------------------

The RTL, testbenches and build of release 1.1 were read again before its
closure, against the house rules and the specification. Each case below was
changed.

.. list-table::
   :header-rows: 1

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - RR-1
     - low
     - The framing sublayer had an APB slave of its own,
       ``hbl_xgtc_regs_apb``, which repeated the PHY's slave, clock
       crossing and interrupt logic with small differences.
     - Both blocks instance the same units: ``hbl_regs_apb`` (reset and
       interrupt synchronizers, the access handshake and the checks of the
       block top), ``hbl_regs_cdc_line`` (the line end of the handshake) and
       ``hbl_regs_irq`` (interrupt status and enable), configured by
       ``hbl_regs_pkg::cdc_cfg``. The framing sublayer's configuration has a
       line response of four cycles and no clock-stop watchdog.
     - ``regs``, ``xgtc_regs_w32``, ``xgtc_regs_w64``, ``onu_irq_*``,
       ``onu_resets_*``
   * - RR-2
     - medium
     - The framer's FIFO of byte totals held 512 allocations and was stated
       never to fill, but up to 32 issued bursts of up to Q =
       ``max_allocs`` x (``max_eqd_frames`` + 2) allocations each can wait
       for their outcomes in traffic that the specification allows. The
       lost bytes also reached the T-CONT counters through an adder per
       counter.
     - Each total is registered once at the framer's output and added
       through one adder shared by the ``TCONT_LOST_BYTES`` counters. The
       FIFO holds Q totals (384 in the shipped builds, three register-file
       macros), one list of the largest size, so the oldest burst without an
       outcome is always whole. When it is full the next allocation waits
       to close until that burst's outcome frees a place. The bound asked
       for, no wait in any allowed traffic, is not met: it would need 32 Q
       totals, and a burst whose close waits can underrun. The case needs
       bursts of very many allocations and is a known issue.
     - ``xgtc_us_*`` (three lists of Q allocations with late outcomes, the
       wait and its release checked), ``onu_us_random_*``,
       ``onu_us_flush_*`` (lost bytes against the model)
   * - RR-3
     - low
     - ``hbl_us_grant_sched.sv`` had grown to 820 lines, past the size at
       which a unit is split.
     - The check stage (the candidate's checks, the held grant with its
       issue and last issue times, the previous burst and the rejection
       registers) moves unchanged, with its assertions, into
       ``hbl_us_grant_check``. The scheduler keeps the queue, the frame
       table bases and the head pipeline.
     - ``us_sched_*``, ``us_random_*``, ``make formal`` (grant tasks),
       ``make mutants`` (M45 follows its line)
   * - RR-4
     - medium
     - The gate-level run of ``hbl_onu`` (``onu_us_random`` for four frames)
       sent only idle XGEM frames downstream, so no netlist delivered an
       XGEM frame of an enabled port.
     - ``onu_gate_traffic`` sends XGEM frames of enabled and other ports
       downstream beside maps of one to three bursts, and SDUs upstream, all
       checked against the model, and ``make pnr-gate`` runs it through
       each routed subsystem netlist.
     - ``onu_gate_traffic_*`` (RTL, the four builds), ``make pnr-gate``
       (every routed ``hbl_onu`` netlist, with encrypted XGEM frames on the
       four key slots)
   * - RR-5
     - low
     - The port lists of both tops were written out in each build wrapper,
       harness top and gate-level shim, the two gate-level reset
       testbenches each had their own clocks, resets and unknown-output
       check, and the two register testbenches each had their own APB
       master.
     - ``syn/hbl_onu_ports.svh`` declares and wires the port groups of both
       tops for every wrapper, top and shim, ``dv/gate/tb_gate_reset_check.sv``
       holds the shared part of the reset testbenches, and
       ``dv/common/apb_master.svh`` drives ``tb_regs`` and ``tb_xgtc_regs``.
     - ``make lint``, ``make elab``, every harness test, ``regs``,
       ``xgtc_regs_*``, ``make pnr-gate``
   * - RR-6
     - low
     - The Makefile wrote the lint and elaboration rules out once for each
       top, and ``onu_us_timing`` counted its verdicts apart from the checks
       of its environment.
     - One lint rule for each tool and one elaboration rule serve both
       tops, and ``onu_us_timing`` counts the verdicts that its environment
       has checked against the model.
     - ``make lint``, ``make elab``, ``onu_us_timing_*``

Review of the XGEM decryption plan
----------------------------------

The plan of XGEM decryption in the framing sublayer was reviewed in the same
way, and the plan was changed for each case below.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - AD-1
     - medium
     - A frame with key index 3 on an enabled port was counted as delivered
       by XGEM receive, whose last beat raised ``frame_delivered``, and was
       then dropped by the decryption stage, so ``XGEM_DELIVERED`` read one
       frame more than the port carried. A frame with no valid key or of a
       port with no key type was counted the same way, and an errored one
       also in ``XGEM_ERRORED``.
     - ``frame_delivered`` and ``frame_errored`` are raised where a frame
       leaves the port, and a dropped frame raises only its drop event.
     - ``onu_decrypt_drops_*`` at the four builds, ``xgpon_w32``,
       ``xgpon_w64``, ``xgspon_w32`` and ``xgspon_w64`` (every drop cause
       among delivered and errored frames, ``XGEM_DELIVERED``,
       ``XGEM_ERRORED`` and the drop counters snapshotted in mid-traffic and
       at the end against the packets seen at the port), and
       ``onu_decrypt_random_*`` (the counters against the model)
   * - AD-2
     - medium
     - The whole beat was XORed with the keystream, so the bytes that TKEEP
       does not keep came out non-zero and carried keystream: bytes 5 to 7
       of the last beat of a PLI-5 frame at W = 64, the TKEEP-0 beat of a
       truncated frame and the one beat of a PLI-0 frame. The stream's rule
       is that such bytes are zero.
     - Only the kept bytes are XORed, and no block is launched for a beat
       that keeps no byte.
     - ``onu_decrypt_pli_*`` at the four builds, ``xgpon_w32``,
       ``xgpon_w64``, ``xgspon_w32`` and ``xgspon_w64`` (every PLI modulo
       16, PLI-0 frames and two truncated frames, one cut just after its
       header, which in XG-PON ends in a TKEEP-0 beat, every byte outside
       TKEEP zero), and ``make formal`` (the properties ``data`` and
       ``launch`` of the records ``decrypt_w32`` and ``decrypt_w64``)
