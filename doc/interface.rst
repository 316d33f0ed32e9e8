Hamble-ONU interface specification
==================================

Hamble-ONU is the PHY adaptation layer of an XG-PON or XGS-PON ONU. It takes
the deserialized downstream line as W-bit words, finds the frame, decodes the
PSBd, descrambles and corrects the 627 RS(248,216) codewords of every frame,
and delivers the XGTC frame on an AXI4-Stream master. Registers are reached
over APB4. This document specifies what is seen at the ports and registers.
Where it is silent on an internal detail, the detail is free.

The upstream burst path and the time-of-day unit are not part of the current
release. Their ports exist with the idle values given below.

Builds and parameters
---------------------

The top level ``hbl_onu_phy`` takes one parameter, ``Cfg`` of type
``hbl_pkg::hbl_cfg_t``, and two type parameters for the grant request and
response (defaults ``hbl_pkg::hbl_grant_req_t`` and
``hbl_pkg::hbl_grant_rsp_t``).

.. list-table::
   :header-rows: 1

   * - Field
     - Range
     - Meaning
   * - ``mode``
     - XG-PON, XGS-PON
     - upstream rate (2.48832 or 9.95328 Gb/s)
   * - ``width``
     - 32, 64
     - datapath width W in bits
   * - ``max_grants``
     - 4 to 64
     - grants per frame the upstream queue holds
   * - ``max_eqd_frames``
     - 0 to 4
     - largest equalization delay in frames
   * - ``profiles``
     - 2 to 8
     - burst profiles
   * - ``max_psync_dist``
     - 0 to 4
     - largest programmable PSync Hamming distance

Four builds are shipped as package constants: ``HBL_CFG_XGPON_W32``,
``HBL_CFG_XGPON_W64``, ``HBL_CFG_XGSPON_W32`` and ``HBL_CFG_XGSPON_W64``. All
four use 32 grants, 4 frames of equalization delay, 4 profiles and a PSync
distance of up to 4. The downstream path is identical in both modes.

.. list-table:: Frame arithmetic
   :header-rows: 1

   * - Quantity
     - W = 32
     - W = 64
   * - words per frame
     - 38,880
     - 19,440
   * - PSBd words
     - 6
     - 3
   * - words per codeword (codeword period P, cycles)
     - 62
     - 31
   * - data and parity words per codeword
     - 54 and 8
     - 27 and 4
   * - delivered beats per frame
     - 33,858
     - 16,929
   * - line clock
     - 311.04 MHz
     - 155.52 MHz

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Clock
     - Frequency
     - Logic
   * - ``clk_line``
     - line rate / W
     - receive and transmit words, downstream path, register file
   * - ``pclk``
     - 100 MHz, asynchronous to ``clk_line``
     - APB4 slave and the clock-crossing front end

Each domain has an active-low asynchronous reset (``rst_line_n``,
``presetn``) that may be asserted at any time and is released inside the
block through a reset synchronizer. Either domain can be reset alone while
the other keeps running.

A line reset returns every line-domain register, counter and state to its
reset value, including the configuration registers. While the line domain is
in reset the outputs hold these values: ``m_axis_tvalid``, ``rx_slip``,
``tx_en``, ``tx_data``, ``grant_req_ready``, ``grant_rsp_valid``,
``s_axis_tready`` and ``pps`` are 0, and ``irq`` is 0. APB accesses to the
line-domain registers end with PSLVERR, as described under Registers.

An APB reset returns the APB slave and its clock-crossing logic to reset. The
line domain keeps its configuration and keeps running, and its interrupt
status is kept. ``irq`` is 0 while ``presetn`` is low.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``clk_line``
     - in
     - 1
     -
     - recovered line clock
   * - ``rst_line_n``
     - in
     - 1
     - async
     - line-domain reset, active low
   * - ``line_active``
     - out
     - 1
     - line
     - low while the line domain is in reset; it falls with ``rst_line_n``
       and rises a few cycles after its release
   * - ``rx_data``
     - in
     - W
     - line
     - deserialized word; bit W-1 is the earliest bit on the line
   * - ``rx_sd``
     - in
     - 1
     - line
     - signal detect from the optical receiver, high when light is present
   * - ``rx_slip``
     - out
     - 1
     - line
     - bit-slip request to the deserializer, compatibility mode only
   * - ``tx_data``
     - out
     - W
     - line
     - transmit word; bit W-1 is sent first
   * - ``tx_en``
     - out
     - W
     - line
     - transmit enable, one bit for each bit of ``tx_data``
   * - ``tx_strobe``
     - in
     - 1
     - line
     - gearbox strobe; in XG-PON a transmit word is taken in each cycle
       with the strobe high (one in four)
   * - ``m_axis_tvalid``
     - out
     - 1
     - line
     - delivered beat valid; there is no TREADY
   * - ``m_axis_tdata``
     - out
     - W
     - line
     - XGTC frame data, first byte in bits W-1 to W-8
   * - ``m_axis_tlast``
     - out
     - 1
     - line
     - last beat of a frame
   * - ``m_axis_tuser``
     - out
     - 69
     - line
     - ``hbl_ds_tuser_t``, see Delivery
   * - ``grant_req_valid``
     - in
     - 1
     - line
     - grant request valid
   * - ``grant_req_ready``
     - out
     - 1
     - line
     - grant request ready
   * - ``grant_req``
     - in
     - struct
     - line
     - grant descriptor (``grant_req_t``)
   * - ``grant_rsp_valid``
     - out
     - 1
     - line
     - grant response valid
   * - ``grant_rsp``
     - out
     - struct
     - line
     - grant outcome (``grant_rsp_t``)
   * - ``s_axis_tvalid``
     - in
     - 1
     - line
     - upstream payload valid
   * - ``s_axis_tready``
     - out
     - 1
     - line
     - upstream payload ready
   * - ``s_axis_tdata``
     - in
     - 2W
     - line
     - upstream payload
   * - ``s_axis_tkeep``
     - in
     - 2W/32
     - line
     - one bit for each 4-byte lane
   * - ``s_axis_tlast``
     - in
     - 1
     - line
     - last beat of a grant's payload packet
   * - ``pps``
     - out
     - 1
     - line
     - one pulse a second
   * - ``tod_sec``
     - out
     - 48
     - line
     - time of day, seconds
   * - ``tod_ns``
     - out
     - 30
     - line
     - time of day, nanoseconds
   * - ``pclk``
     - in
     - 1
     -
     - APB clock
   * - ``presetn``
     - in
     - 1
     - async
     - APB-domain reset, active low
   * - ``paddr``
     - in
     - 12
     - APB
     - byte address; bits 1:0 are ignored
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - APB
     - write data
   * - ``pstrb``
     - in
     - 4
     - APB
     - write strobes; a write must have all four set
   * - ``pprot``
     - in
     - 3
     - APB
     - ignored
   * - ``prdata``
     - out
     - 32
     - APB
     - read data
   * - ``pready``
     - out
     - 1
     - APB
     - access complete
   * - ``pslverr``
     - out
     - 1
     - APB
     - access failed
   * - ``irq``
     - out
     - 1
     - APB
     - combined interrupt, level, active high

In the current release the upstream and time-of-day outputs hold their idle
values at all times: ``tx_data``, ``tx_en``, ``grant_req_ready``,
``grant_rsp_valid``, ``grant_rsp``, ``s_axis_tready``, ``pps``, ``tod_sec``
and ``tod_ns`` are 0. No grant or payload transfer is accepted.

Upstream rules
~~~~~~~~~~~~~~

The upstream path is built in a later release. These rules of its ports are
fixed now, so that the framing sublayer can be designed against them.

Every accepted grant first gets a verdict on ``grant_rsp`` when it is checked
at the head of the queue: ISSUED, or a final rejection (LATE, OVERLAP,
BAD_FRAME, BAD_PROFILE or FLUSHED). An issued grant later gets exactly one
final outcome (SENT, UNDERRUN or ABANDONED). Verdicts come in grant order,
outcomes of issued grants come in grant order, and a grant's verdict comes
before its outcome. The payload source sends one TLAST-delimited packet for
each issued grant, in verdict order, and none for a rejected grant, so a
rejected grant never holds up the payload of the grants behind it.

Loss of frame or of signal invalidates the frame timing of every frame
received before it. A grant whose frame was received before the loss is
rejected as BAD_FRAME, and ``tx_en`` stays low from the loss until sync is
declared again.

A line reset cancels every outstanding grant and packet without a response.
``line_active`` tells the sublayer that this happened. After it rises again,
the source starts with a new packet and forgets the grants it had submitted.

When the line clock stops, ``tx_en`` is forced low from the APB domain
without waiting for a line clock edge, so the laser cannot stay on.

Line format
-----------

The line carries bits in the order they are sent. Within a word, bit W-1 is
the earliest. Within a byte the most significant bit is sent first, so byte k
of a frame sits in bits W-1-8j down to W-8-8j of its word, with j = k mod
(W/8). Multi-byte fields are big-endian. The frame format follows ITU-T
G.987.3, 10-Gigabit-capable passive optical networks (XG-PON): Transmission
convergence (TC) layer specification, in its clauses on the downstream PHY
frame, the PSBd, hybrid error correction, FEC and scrambling. The bit
numbering, the HEC layout and the scrambler seeding below are this block's
reading of that recommendation, and the model, the RTL and the independent
checks all follow it.

Downstream PHY frame
~~~~~~~~~~~~~~~~~~~~

A frame is 155,520 bytes, sent every 125 µs. It starts with the 24-byte PSBd,
followed by 627 RS(248,216) codewords of 248 bytes. Each codeword has 216
data bytes followed by 32 parity bytes. The data bytes of the 627 codewords,
in order, form the 135,432-byte XGTC frame.

.. list-table:: PSBd
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 7
     - PSync, 0xC5E51840FD59BB49
   * - 8 to 15
     - SFC structure, masked
   * - 16 to 23
     - PON-ID structure, masked

The SFC and PON-ID structures are sent XORed with 0x0F0F0F0F0F0F0F0F. After
unmasking, each is a 64-bit value with this layout:

.. list-table::
   :header-rows: 1

   * - Bits
     - Content
   * - 63 to 13
     - the 51-bit field (SFC or PON-ID), most significant bit first
   * - 12 to 1
     - BCH(63,51) check bits
   * - 0
     - parity bit

Bits 63 to 1 form a systematic BCH(63,51) codeword. Bit 63 is the coefficient
of x^62 and bit 1 that of x^0. The check bits are the remainder of the field
polynomial times x^12 divided by g(x) = x^12 + x^10 + x^8 + x^5 + x^4 + x^3 + 1.
The parity bit makes the XOR of all 64 bits zero. The code has a minimum
distance of 6.

HEC decoding of a received structure has exactly two outcomes. It is valid
when the structure lies within two bit errors of a codeword, anywhere in the
64 bits, and the field is then taken from that codeword. It fails otherwise,
which includes every pattern of exactly three bit errors. Four or more errors
can be miscorrected.

Scrambler
~~~~~~~~~

Every bit after the PSBd, parity bytes included, is XORed with a keystream
k0, k1, ... that restarts at the first bit after each PSBd. The keystream is
that of the x^58 + x^39 + 1 frame-synchronous scrambler. Its first 58 bits are
the preset, SFC bit 50 down to SFC bit 0 followed by seven ones. After that,
k(n) = k(n-39) XOR k(n-58). The SFC used is the frame's own, after HEC
correction.

Reed-Solomon code
~~~~~~~~~~~~~~~~~

The code is over GF(2^8) with the primitive polynomial
x^8 + x^4 + x^3 + x^2 + 1 and α = 0x02. RS(248,216) is RS(255,223) shortened by
seven leading zero symbols. Its generator polynomial is the product of
(x - α^i) for i = 0 to 31. Codewords are systematic, and the first byte sent is
the coefficient of x^247. Up to 16 symbol errors are corrected.

Receive interface
-----------------

``rx_data`` is sampled on every rising edge of ``clk_line``. The word boundary
of the deserializer is arbitrary, so a frame can start at any bit of a word.
The bit offset of a frame is the number of bits of its word that come before
the first PSync bit, 0 to W-1.

``rx_sd`` is sampled with ``rx_data``. A low sample marks the word received in
the same cycle as the first lost word. When the bit offset of the frame is not
0, each frame word takes bits from two received words, and a frame word counts
as lost when any of its bits came from a lost word.

In compatibility mode the block does not shift words itself. It pulses
``rx_slip`` high for one cycle to ask the deserializer to drop one bit, which
moves every later bit one position earlier in the words. The deserializer must
apply a slip to the words it delivers no more than 16 cycles after the pulse.
The block leaves at least 32 cycles between two pulses.

Frame synchronization
---------------------

The synchronizer has three states, reported in ``SYNC_STATUS``: hunt,
pre-sync and sync. A PSync match is a position in the bit stream where the 64
bits that start there differ from the PSync in no more than the programmed
number of bits (``SYNC_CTRL.psync_dist``, limited to the build's maximum).

In hunt and pre-sync the block looks for matches at every bit offset of every
word. Each match starts a candidate with its position, as long as fewer than
four candidates are held. A candidate expects its next match exactly one frame
(155,520 bytes) later at the same bit offset. A candidate whose expected match
is missing is dropped. A candidate that has matched at its expected position
``confirm_count`` times in a row wins. With the default ``confirm_count`` of
1, sync is declared at the second PSync of a correctly spaced pair. The state
is pre-sync while any candidate is held and hunt otherwise. When two
candidates win in the same cycle, the one with the smaller bit offset is
taken.

A match whose position is not repeated one frame later is a decoy. When no
more than three decoys fall within any window of one frame length, the true
PSync always gets a candidate, and sync is declared at its second occurrence
(with the default confirm count). More decoys can delay sync. A decoy can
never cause sync, because it must repeat at the exact frame spacing to be
confirmed.

Sync is declared at the word that carries the confirming PSync, and that frame
is the first one delivered. While in sync, the block checks for a PSync
match at every expected PSync position and at the locked bit offset. A missing
PSync is counted and raises the PSYNC_MISSED event, and the frame is still
processed. After ``loss_count`` consecutive missing PSyncs the block raises
FRAME_LOST and returns to hunt at that position, so the frame that would have
started there is not delivered. A correct PSync clears the count.

Loss of signal has two sources: ``rx_sd`` low, and a run of ``los_run``
consecutive words without a transition (all bits of the word equal to each
other and to the last bit of the previous word). A ``los_run`` of 0 disables
the second source. On loss of signal the block enters hunt at once, drops
every candidate, raises SIGNAL_LOST and sets ``SYNC_STATUS.los``. The first
lost word is the word received with ``rx_sd`` low, or the word that completes
the run. Loss of signal ends at the first word received with ``rx_sd`` high
that has a transition. The block stays in hunt, creating no candidate, while
the loss lasts.

In internal mode the bit offset in ``SYNC_STATUS.bit_offset`` is the offset of
the frame in the received words, taken from the winning candidate, and the
block shifts the words itself. In compatibility mode the block slips the
deserializer until the PSync of the first candidate is at offset 0. It
tracks one candidate at a time in this mode, so the decoy figure above holds
for internal mode only. ``bit_offset`` then counts the slips issued since the
line reset, modulo W, which again gives the offset of the frame relative to
the deserializer's original word boundary. With the default confirm count
sync is declared at the second PSync from any initial offset in both modes.

The mode and the match distance follow the register while the state is
hunt. The confirm and loss counts follow it while the state is hunt and are
also taken in the word in which sync is lost. All four are held otherwise,
so a change takes effect from the next hunt. Because the comparison is
pipelined, a new match distance applies only to words compared after it is
taken. A missing PSync that ends sync also raises
PSYNC_MISSED, and the word in which sync is lost is already searched for new
candidates.

PSBd processing
---------------

For each frame in sync, the SFC and PON-ID structures are unmasked and
HEC-decoded.

An SFC that fails HEC discards the frame. No beat of a discarded frame is
delivered, SFC_HEC_FAIL is raised and the frame is counted.

The block predicts each frame's SFC. The prediction is empty when sync is
declared. For each frame in sync, a valid SFC that differs from a non-empty
prediction raises SFC_JUMP, and the valid SFC is accepted. The prediction for
the next frame is the accepted SFC plus one modulo 2^51, or, when the SFC
failed HEC, the previous prediction plus one. So one discarded frame does not
cause a jump on the next valid one, and the wrap from 2^51 - 1 to 0 is not a
jump. ``SFC`` holds the last valid SFC.

A PON-ID that fails HEC raises PONID_HEC_FAIL and is counted, and the stored
PON-ID is kept. A valid PON-ID that differs from the stored one, or that is
the first valid one since the line reset, is stored and raises PONID_CHANGE.

Delivery
--------

Each delivered frame is a packet on the AXI4-Stream master: one beat for each
data word of each codeword, in line order, with the parity words and the PSBd
left out. ``m_axis_tdata`` holds the corrected, descrambled word. Beats are
not back to back, because the parity words and the PSBd leave gaps, and there
is no backpressure. The latency from the SerDes port to the delivery port is
fixed for a build and a bit offset, and is the same for every codeword.

.. list-table:: ``hbl_ds_tuser_t`` (69 bits, listed from the most significant field)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``sfc``
     - 51
     - the frame's SFC on its first beat, 0 on every other beat
   * - ``cw_index``
     - 10
     - index of the beat's codeword in the frame, 0 to 626
   * - ``corrected``
     - 5
     - symbols corrected in the beat's codeword, 0 to 16
   * - ``uncorrectable``
     - 1
     - the beat's codeword had more errors than could be corrected
   * - ``truncated``
     - 1
     - on the last beat of a truncated frame only
   * - ``sof``
     - 1
     - first beat of a frame

A codeword is correctable when its decoding finds at most 16 errors and every
error position lies within the 248 symbols. A correctable codeword is
delivered corrected. Any other codeword is delivered exactly as received
(after descrambling) with ``uncorrectable`` set and ``corrected`` 0. Every
delivered codeword therefore has a zero syndrome or is flagged. A codeword
with more than 16 errors can, rarely, lie within 16 errors of another
codeword and is then delivered as that codeword.

``m_axis_tlast`` is set on the last beat of codeword 626. A frame whose SFC
failed HEC delivers no beat.

When the signal is lost during a frame that is being delivered, the frame is
truncated. Its codewords whose last word was received before the first lost
word are delivered in full. The last beat of the last such codeword carries
``m_axis_tlast`` and ``truncated``. The codeword in which the signal was lost
and everything after it are not delivered. When no codeword of the frame is
complete, the frame delivers no beat. Every delivered frame therefore begins
with ``sof`` and ends with ``m_axis_tlast``, and every word of the frame is
delivered at most once.

Statistics
----------

The statistics count what is delivered. Corrected symbols, corrected bits
(the number of bits flipped by correction) and uncorrectable codewords are
summed over the codewords of delivered frames. A frame is counted as
delivered, truncated frames included, when its last beat leaves.

The bit-error estimate works over an interval of ``BER_INTERVAL`` frames,
counting delivered and discarded frames. An interval of 0 disables it. The
error count of an interval is the sum, over the codewords delivered in its
frames, of the corrected bits plus 128 for each uncorrectable codeword. It
saturates at 2^32 - 1. A new ``BER_INTERVAL`` applies to the interval in
progress, which ends at the next frame if it has already counted that many
frames. Writing 0 drops the frames and errors counted so far. At
the end of each interval the count is stored in ``BER_LAST`` and compared
with the thresholds. Signal fail sets when the count is at least ``SF_SET``
and clears when it is at most ``SF_CLEAR``. Signal degrade works the same way
with ``SD_SET`` and ``SD_CLEAR``. Each change raises its event, and
INTERVAL_DONE is raised at the end of every interval. Both flags are cleared
by a line reset and are otherwise held through a loss of sync.

All counters are 32 bits, wrap at 2^32 and are cleared by a line reset.
Writing 1 to ``SNAPSHOT`` bit 0 copies every counter, in one line cycle, into
the registers that software reads, so a set of reads is consistent.

Registers
---------

APB access
~~~~~~~~~~

The block is an APB4 slave with 32-bit registers on word addresses. A write
must set all four ``pstrb`` bits. A write with any strobe clear ends with
PSLVERR and changes nothing. An access to an address not listed ends with
PSLVERR and reads 0. Writes to read-only registers are ignored without error.

Registers in the APB domain complete with no wait state. Registers in the line
domain are reached through a request and acknowledge handshake that carries
one access at a time across the clock boundary, so ``pready`` stays low for a
few cycles of each clock. One access is in flight at a time, and accesses
take effect in the order they complete.

A line-domain access ends with PSLVERR, and takes no effect, when the line
domain is in reset at its start or enters reset before it completes. An
access that started before a line reset is never applied after the reset
ends. An access starting more than 8 ``pclk`` cycles after ``rst_line_n`` is
released completes normally. An access starting within that window either
completes normally or ends with PSLVERR and no effect.

When the line domain does not answer within 64 ``pclk`` cycles, because its
clock has stopped, the access ends with PSLVERR and ``CDC_STATUS.timeout`` is
set. A write that timed out may be applied later, once, if the line clock
resumes. Until the late answer arrives, ``CDC_STATUS.pending`` reads 1 and
every line-domain access ends with PSLVERR at once.

An APB reset in mid-access abandons the access. Its write is applied at most
once, and no later access is affected. To make sure of this, the first
line-domain access after an APB reset waits until the line domain has been
seen running for at least nine line cycles, which takes well under 64
``pclk`` cycles at the line clocks of both widths.

A line reset clears ``CDC_STATUS.pending``, because the access it waited for
can no longer be answered. ``CDC_STATUS.timeout`` is kept.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Domain
     - Reset
   * - 0x000
     - ``ID``
     - RO
     - APB
     - 0x48424C01
   * - 0x004
     - ``BUILD``
     - RO
     - APB
     - build
   * - 0x008
     - ``CDC_STATUS``
     - RO, W1C
     - APB
     - 0
   * - 0x100
     - ``SYNC_CTRL``
     - RW
     - line
     - 0x00003120
   * - 0x104
     - ``LOS_CTRL``
     - RW
     - line
     - 0x00000040
   * - 0x108
     - ``SYNC_STATUS``
     - RO
     - line
     - 0
   * - 0x110
     - ``SFC_LO``
     - RO
     - line
     - 0
   * - 0x114
     - ``SFC_HI``
     - RO
     - line
     - 0
   * - 0x118
     - ``PONID_LO``
     - RO
     - line
     - 0
   * - 0x11C
     - ``PONID_HI``
     - RO
     - line
     - 0
   * - 0x120
     - ``IRQ_STATUS``
     - RO, W1C
     - line
     - 0
   * - 0x124
     - ``IRQ_ENABLE``
     - RW
     - line
     - 0
   * - 0x140
     - ``BER_INTERVAL``
     - RW
     - line
     - 0x00001F40
   * - 0x144
     - ``SF_SET``
     - RW
     - line
     - 0xFFFFFFFF
   * - 0x148
     - ``SF_CLEAR``
     - RW
     - line
     - 0
   * - 0x14C
     - ``SD_SET``
     - RW
     - line
     - 0xFFFFFFFF
   * - 0x150
     - ``SD_CLEAR``
     - RW
     - line
     - 0
   * - 0x154
     - ``STATS_STATUS``
     - RO
     - line
     - 0
   * - 0x158
     - ``SNAPSHOT``
     - WO
     - line
     - 0
   * - 0x180 to 0x1A8
     - counters
     - RO
     - line
     - 0

Unused bits read 0 and are ignored on write.

.. list-table:: Fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``BUILD``
     - 7:0
     - ``width``
     - W
   * - ``BUILD``
     - 8
     - ``xgspon``
     - 1 in the XGS-PON build
   * - ``BUILD``
     - 15:12
     - ``max_eqd_frames``
     - build maximum
   * - ``BUILD``
     - 19:16
     - ``profiles``
     - build value
   * - ``BUILD``
     - 22:20
     - ``max_psync_dist``
     - build maximum
   * - ``BUILD``
     - 31:24
     - ``max_grants``
     - build value
   * - ``CDC_STATUS``
     - 0
     - ``line_reset``
     - the line domain is in reset (RO)
   * - ``CDC_STATUS``
     - 1
     - ``timeout``
     - a line-domain access timed out; write 1 to clear
   * - ``CDC_STATUS``
     - 2
     - ``pending``
     - a timed-out access is still unanswered (RO)
   * - ``SYNC_CTRL``
     - 0
     - ``compat``
     - 1 selects compatibility (bit-slip) mode
   * - ``SYNC_CTRL``
     - 6:4
     - ``psync_dist``
     - PSync match distance, reset 2; a larger value than the build maximum
       is stored as the maximum
   * - ``SYNC_CTRL``
     - 10:8
     - ``confirm_count``
     - matches at the expected position needed for sync, reset 1; 0 acts
       as 1
   * - ``SYNC_CTRL``
     - 15:12
     - ``loss_count``
     - consecutive missing PSyncs for loss of frame, reset 3; 0 acts as 1
   * - ``LOS_CTRL``
     - 15:0
     - ``los_run``
     - words without a transition for loss of signal, reset 64; 0 disables
   * - ``SYNC_STATUS``
     - 1:0
     - ``state``
     - 0 hunt, 1 pre-sync, 2 sync
   * - ``SYNC_STATUS``
     - 4
     - ``los``
     - loss of signal
   * - ``SYNC_STATUS``
     - 13:8
     - ``bit_offset``
     - bit offset of the frame
   * - ``SFC_LO``, ``SFC_HI``
     - 31:0, 18:0
     - ``sfc``
     - last valid SFC; reading ``SFC_LO`` captures the upper bits, which
       the next read of ``SFC_HI`` returns
   * - ``PONID_LO``, ``PONID_HI``
     - 31:0, 18:0
     - ``ponid``
     - stored PON-ID, with the same capture rule
   * - ``PONID_HI``
     - 31
     - ``known``
     - a valid PON-ID has been stored since the line reset
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - 14:0
     - events
     - see the event table
   * - ``BER_INTERVAL``
     - 15:0
     - ``frames``
     - interval length in frames, reset 8,000 (one second)
   * - ``STATS_STATUS``
     - 0, 1
     - ``sf``, ``sd``
     - signal fail, signal degrade
   * - ``SNAPSHOT``
     - 0
     - ``take``
     - write 1 to copy every counter; reads 0

.. list-table:: Counters (values as of the last snapshot)
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x180
     - ``CORRECTED_SYMBOLS``
     - symbols corrected in delivered codewords
   * - 0x184
     - ``CORRECTED_BITS``
     - bits corrected in delivered codewords
   * - 0x188
     - ``UNCORRECTABLE_CWS``
     - uncorrectable delivered codewords
   * - 0x18C
     - ``FRAMES_DELIVERED``
     - delivered frames, truncated ones included
   * - 0x190
     - ``FRAMES_DISCARDED``
     - frames discarded for an SFC that failed HEC, counted when the first
       word of their codeword 0 is received
   * - 0x194
     - ``FRAMES_TRUNCATED``
     - truncated frames
   * - 0x198
     - ``PSYNC_MISSED``
     - missing PSyncs in sync
   * - 0x19C
     - ``SFC_HEC_FAILS``
     - SFC structures that failed HEC
   * - 0x1A0
     - ``PONID_HEC_FAILS``
     - PON-ID structures that failed HEC
   * - 0x1A4
     - ``SFC_JUMPS``
     - SFC jumps
   * - 0x1A8
     - ``BER_LAST``
     - error count of the last complete interval

Interrupts
~~~~~~~~~~

Each event sets its bit of ``IRQ_STATUS`` a few line cycles after it occurs.
A status bit stays set until software writes 1 to it. When an event occurs in
the same cycle as the write that clears its bit, the bit stays set. ``irq`` is
high while any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``, and it
follows the line domain through a two-stage synchronizer into the ``pclk``
domain.

.. list-table:: Events
   :header-rows: 1

   * - Bit
     - Event
     - Raised when
   * - 0
     - SYNC_GAINED
     - sync is declared
   * - 1
     - FRAME_LOST
     - ``loss_count`` consecutive PSyncs are missing
   * - 2
     - SIGNAL_LOST
     - loss of signal starts
   * - 3
     - PSYNC_MISSED
     - a PSync is missing in sync
   * - 4
     - SFC_HEC_FAIL
     - an SFC fails HEC
   * - 5
     - SFC_JUMP
     - a valid SFC differs from its prediction
   * - 6
     - PONID_HEC_FAIL
     - a PON-ID fails HEC
   * - 7
     - PONID_CHANGE
     - a new PON-ID is stored
   * - 8
     - FRAME_TRUNCATED
     - a truncated frame ends
   * - 9
     - UNCORRECTABLE
     - an uncorrectable codeword is delivered
   * - 10
     - SF_SET
     - signal fail sets
   * - 11
     - SF_CLEAR
     - signal fail clears
   * - 12
     - SD_SET
     - signal degrade sets
   * - 13
     - SD_CLEAR
     - signal degrade clears
   * - 14
     - INTERVAL_DONE
     - a bit-error interval ends

Software header
~~~~~~~~~~~~~~~

``sw/hbl_onu_phy_regs.h`` gives the offsets, field masks and shifts of this
map for C.
