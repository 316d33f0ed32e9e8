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
testbenches. Every test is listed in ``dv/tests.list`` and run by
``make test``.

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

Planned tests
-------------

These belong to units that are not built yet. They are listed here so that
the cases from the design review are not lost.

.. list-table::
   :header-rows: 1

   * - Case
     - Test to write
   * - DR-1
     - change the equalization delay up and down with grants of several
       frames pending, at D = 4, and check every burst's first bit
   * - DR-2, SR-2
     - mix rejected, flushed, underrun and sent grants, check each later
       burst's payload bit for bit, and check that a rejected grant's
       verdict comes before the valid grant behind it needs its payload
   * - DR-4
     - commit a profile bank with bursts issued and held
   * - DR-5
     - every accepted grant gets one verdict and at most one outcome, in
       order, including loss of signal during a burst (also a formal
       property)
   * - DR-7
     - random payload gaps at the stated minimum duty over long and
       back-to-back bursts, and one below it that underruns
   * - DR-9
     - minimum-gap bursts at every relative bit offset, both widths, both
       modes
   * - SR-1
     - loss of signal after a map was delivered, then a grant for that
       frame: rejected as BAD_FRAME, transmit enable low until sync
   * - SR-3
     - stop the line clock during a burst: transmit enable falls without a
       line clock edge
   * - SR-4
     - line reset with grants accepted and a packet half sent: no response
       for them, ``line_active`` low, and the next grant takes a new packet
   * - DR-6
     - time-of-day capture programmed on a discarded superframe raises the
       missed status
   * - burst timing target
     - 10,000 random grants, first preamble bit and both enable edges on
       the bit the model predicts
   * - time-of-day target
     - PSBd timestamp equal to the model to the bit
