Hamble-ONU interface specification
==================================

Hamble-ONU is the PHY adaptation layer of an XG-PON or XGS-PON ONU. It takes
the deserialized downstream line as W-bit words, finds the frame, decodes the
PSBd, descrambles and corrects the 627 RS(248,216) codewords of every frame,
and delivers the XGTC frame on an AXI4-Stream master. Registers are reached
over APB4. This document specifies what is seen at the ports and registers.
Where it is silent on an internal detail, the detail is free.

Upstream, it sends a burst for every grant that the framing sublayer passes
in, timed from the arrival of the downstream frame and built bit exactly with
preamble, delimiter, RS(248,232) parity and scrambling. A time-of-day unit
keeps the local time, drives a 1PPS output and timestamps the arrival of a
programmed superframe.

The subsystem top ``hbl_onu`` joins the PHY to the XGTC framing sublayer
``hbl_xgtc``, which parses the delivered XGTC frame, delivers the XGEM frames
of enabled ports in clear, turns the bandwidth map into the PHY's grants and
builds the content of every issued burst from an SDU source. It is specified
in the chapters from "Subsystem hbl_onu" on. The PHY can be used alone.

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

Deserializer latency at a slip
------------------------------

The block takes the deserializer's latency from the slip count alone, so a
deserializer used in compatibility mode must meet the contract below. The
line bits are numbered as the deserializer delivers them before any slip, so
that the word sampled at edge e holds line bits eW to eW + W - 1. After n
slips since the line reset, the word sampled at edge e must hold line bits
eW + s to eW + s + W - 1, where s is n modulo W.

Each slip therefore moves the word boundary one bit later in the line, and
the latency from the line to ``rx_data`` falls by one bit. The slip that
brings s back to 0 raises the latency by W - 1 bits instead, and the last
W - 1 bits of the word before it are delivered again. The latency after n
slips is the one after n modulo W slips, so it repeats every W slips, as a
barrel shifter over two received words gives. The deserializer's boundary
returns to that of no slip at the line reset, as the slip count does.

The frame arrival T of the Time base section, and with it every burst's
timing and the captured time of day, rests on this contract. With a
deserializer that drops one bit at each slip and never delivers a bit again,
T falls W bits short of the true arrival for every W slips since the line
reset, and the block cannot detect it.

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
the run. An expected PSync that reaches a lost word is not checked, so it
is not counted as missing, and the frame it would start is not delivered.
Loss of signal ends at the first word received with ``rx_sd`` high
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
hunt, and a hunt word in which a new mode is taken starts no candidate. The confirm and loss counts follow it while the state is hunt and are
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
fixed for a build and a bit offset, and is the same for every codeword. Of
it, the RS decoder takes at most three codeword periods from a codeword's
first word in to its first word out (186 line cycles at W = 32, 93 at
W = 64).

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
frames. Writing 0 drops the frames and errors counted so far. At the end of
each interval the count is stored in ``BER_LAST`` and compared with the
thresholds. A clear signal-fail flag sets when the count is at least
``SF_SET``, and a set flag clears when it is at most ``SF_CLEAR``. Signal
degrade works the same way with ``SD_SET`` and ``SD_CLEAR``. Each change
raises its event, and INTERVAL_DONE is raised at the end of every interval.
Both flags are cleared by a line reset and are otherwise held through a loss
of sync.

All counters are 32 bits, wrap at 2^32 and are cleared by a line reset.
Writing 1 to ``SNAPSHOT`` bit 0 copies every counter, in one line cycle, into
the registers that software reads, so a set of reads is consistent.

Upstream burst path
-------------------

The upstream path sends one burst for each grant that the framing sublayer
passes in. It times the burst from the arrival of the downstream frame that
carried the grant, fetches the burst's payload over the payload stream, adds
preamble, delimiter and RS(248,232) parity, scrambles it and places it bit
exactly in the transmit words.

Time base
~~~~~~~~~

Edges of ``clk_line`` are counted. Line bits are numbered as the deserializer
delivers them before any slip, so that with no slip the receive word sampled
at edge e holds line bits eW to eW + W - 1, bit W-1 of ``rx_data`` being line
bit eW. The arrival of a frame is the line bit of its PSync's first bit,
T = eW + d with d = s + o, where e is the edge that sampled the receive word
holding that bit, s is the number of slips since the line reset modulo W, and
o is the position of that bit in the received word. The arrival offset d is 0
to 2W - 2, and T lies in the span of edge e + 1 when d is W or more. In
compatibility mode the PSync is at position 0 of the slipped word, so o is 0
and ``SYNC_STATUS.bit_offset`` reads s. In internal mode
``SYNC_STATUS.bit_offset`` reads o, and s counts the slips made in
compatibility mode before a change to internal mode, which the deserializer
keeps until the line reset. T therefore keeps its meaning in both modes and
across a mode change. This holds for a deserializer that meets the latency
contract given under Deserializer latency at a slip.

An upstream bit lasts R line bits, with R = 1 in the XGS-PON build and R = 4
in the XG-PON build. The transmit time of edge e is tau(e) = eW / R upstream
bits.

- XGS-PON: the transmit word sampled at edge e holds upstream bits tau(e) to
  tau(e) + W - 1, bit W-1 of ``tx_data`` first.
- XG-PON: the gearbox takes a transmit word only at an edge with
  ``tx_strobe`` high. The word taken at such an edge e holds upstream bits
  tau(e) to tau(e) + W - 1, and each of its bits lasts four line bits.
  ``tx_strobe`` must be high at every fourth edge and low at the others, at a
  phase the block does not choose. The block follows the last strobe it has
  seen. ``tx_data`` and ``tx_en`` change only right after an edge with the
  strobe high, and only their values at strobe edges are defined. Until the
  first strobe after a line reset ``tx_en`` is 0. When the phase changes,
  the word taken at the first strobe of the new phase can be the one
  prepared for the old phase, ``tx_en`` is 0 at the next four strobes, and
  every burst whose window meets those strobes is abandoned, with ``tx_en``
  0 for the rest of its window. A burst that the block has already started
  to prepare, which can be one whose u0 lies up to M edges after the first
  strobe of the new phase, is abandoned too. Later bursts follow the new
  phase.

Upstream words are 4 bytes, so one upstream word is 32 upstream bits. Grant
start times and lengths are counted in upstream words. The upstream frame
is 125 µs long: 38,880 words in XGS-PON and 9,720 words in XG-PON.

Grant descriptor
~~~~~~~~~~~~~~~~

.. list-table:: ``hbl_grant_req_t`` (111 bits, listed from the most significant field)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``start_ref``
     - 1
     - start reference: 0 when ``start`` marks the first preamble bit, 1
       when it marks the first bit after the delimiter (see Frame timing)
   * - ``tag``
     - 8
     - returned with every response to the grant
   * - ``sfc_low``
     - 8
     - SFC bits 7 to 0 of the downstream frame whose bandwidth map carried
       the grant
   * - ``start``
     - 16
     - start time, upstream words from the start of the upstream frame,
       which can lie past the frame's end (see Grant checks and issue)
   * - ``length``
     - 16
     - payload length in upstream words, parity not included
   * - ``profile``
     - 3
     - burst profile
   * - ``fec_on``
     - 1
     - the payload is sent with RS(248,232) parity
   * - ``seed``
     - 58
     - scrambler preset for the burst

A grant is accepted at an edge with ``grant_req_valid`` and ``grant_req_ready``
high. ``grant_req_ready`` is high while the grant queue has room, which is
``max_grants`` times (``max_eqd_frames`` + 1) grants, and is low while the
line domain is in reset, while ``US_CTRL.enable`` is 0 and while a flush is
in progress. The queue holds the grants that have been accepted and have no
verdict yet. ``grant_req_ready`` is 0 whenever it is full, and rises again no
more than 2 edges after the verdict that makes room. One grant can be
accepted at every edge.

Frame timing
~~~~~~~~~~~~

The block keeps the timing of the last ``max_eqd_frames`` + 2 downstream
frames received in sync. For each frame whose SFC passed HEC it holds SFC
bits 7 to 0, the arrival T and the values of ``RESPONSE_TIME`` and
``EQ_DELAY`` in force when the frame's PSBd was decoded. A frame whose SFC
failed HEC takes its place in the table with no timing, so it pushes the
oldest frame out like any other. A new entry removes an older one with the
same SFC bits 7 to 0, so a grant always finds the newest frame with its
``sfc_low``. A frame's entry is written, and the oldest frame dropped, within
64 line cycles after the edge that sampled its PSync's first bit. A write to either
register whose APB access completes before the edge that samples the word
holding the frame's PSync first bit applies to that frame. A write whose
access starts 64 or more line cycles after that edge applies from the next
frame. Writes in between apply to one or the other.

The upstream frame of downstream frame n starts at line bit
T(n) + RESPONSE_TIME(n) + EQ_DELAY(n), with the two register values held
for frame n, which is upstream bit

::

    F(n) = ceil((T(n) + RESPONSE_TIME(n) + EQ_DELAY(n)) / R)

so in XG-PON the upstream frame start is rounded up to the next upstream bit.
A grant of frame n with start s sends the first bit of its preamble at
upstream bit u0. With ``start_ref`` at 0, ``start`` marks that bit. With
``start_ref`` at 1, ``start`` marks the first bit after the delimiter, and
u0 lies earlier by the preamble and delimiter, 64 (r + 1) bits:

::

    u0 = F(n) + 32 s                    (start_ref = 0)
    u0 = F(n) + 32 s - 64 (r + 1)       (start_ref = 1)

where r is the ``repeats`` value of the grant's profile in the profile bank
active at the grant's check edge c(k), which is the bank the burst is sent
with. With ``start_ref`` at 1, u0 lies before F(n) when 32 s < 64 (r + 1),
by up to 16,384 bits. Every check and timing rule below takes this u0.

With ``start_ref`` at 1, ``start`` can also lie at or past the upstream frame
length, by up to the largest random delay of a serial-number response (see
the start limits under Grant checks and issue). Such a grant is timed by the
same formula from F(n), the start of its own frame, so its burst lies in the
time of the next upstream frame. Of the BAD_FRAME limits, only the start
limit differs between the two values, and the limit on ``length`` is the
same for both.

``start_ref`` at 1 gives the reference of the StartTime field of the
bandwidth map's allocation structure in ITU-T G.987.3, 10-Gigabit-capable
passive optical networks (XG-PON): Transmission convergence (TC) layer
specification, clause 8 (XGTC framing), where StartTime locates the first
word of the upstream XGTC burst and the PSBu of the PHY adaptation sublayer
(clause 10) is sent ahead of it. ITU-T G.9807.1, 10-Gigabit-capable symmetric
passive optical network (XGS-PON), Annex C, keeps the same reference. This
reading follows the framing sublayer's design, and the text of the two
recommendations was not at hand to check the clauses when this section was
revised.

Loss of sync (FRAME_LOST, or SIGNAL_LOST in sync) drops every entry, so a grant
for a frame received before the loss is rejected as BAD_FRAME, and ``tx_en``
stays 0 from the loss until a frame received after sync is declared again
is used. This includes a frame whose PSync arrived before the loss and whose
PSBd is decoded after it, which never enters the table.

Burst
~~~~~

A burst is this sequence of bits, sent without a gap from u0 on:

1. the preamble: the profile's 64-bit preamble pattern, bit 63 first,
   repeated ``repeats`` times (0 to 255);
2. the profile's 64-bit delimiter, bit 63 first;
3. the payload: the ``length`` words of the grant's payload packet, each word
   bit 31 first. With ``fec_on`` the payload is cut into codewords of 58 words,
   the last of which can be shorter, and each codeword is followed by its 4
   parity words.
4. Part 3 is scrambled. It is XORed with the keystream of the x^58 + x^39 + 1
   scrambler, restarted for every burst, whose first 58 bits are the
   descriptor's ``seed`` bit 57 down to bit 0, and k(n) = k(n-39) XOR k(n-58)
   after that. The preamble and delimiter are not scrambled.

The parity of a codeword of 58 words is that of RS(248,232), which is
RS(255,239) shortened by seven leading zero symbols, over the field and with
the bit order of the downstream code and the generator polynomial the product
of (x - α^i) for i = 0 to 15. A short final codeword of m words (1 to 57) is
shortened further by zero prefix: its parity is that of 239 - 4m zero bytes
followed by its 4m data bytes, and nothing of the prefix is sent.

With r repeats, L words and C = ceil(L / 58) codewords, the burst has
B = 64 (r + 1) + 32 (L + 4C) bits with ``fec_on`` and 64 (r + 1) + 32 L
without. Its last bit is u1 = u0 + B - 1. ``tx_en`` is 1 for the upstream bits
u0 - ``lead`` to u1 + ``lag`` (``LASER_CTRL``), and ``tx_data`` carries the
burst's bits at u0 to u1. Every other bit of ``tx_data``, the lead and lag
included, is 0, and ``tx_en`` is 0 outside every burst's window.

The burst words of a burst are its bits cut into W-bit words from u0 on:
burst word k holds burst bits kW to kW + W - 1.

Payload stream
~~~~~~~~~~~~~~

The payload source sends one packet, delimited by ``s_axis_tlast``, for each
grant with an ISSUED verdict, in verdict order, and none for a rejected grant.
A beat carries 2W/32 words. The first word of a beat is in bits 2W-1 to 2W-32
and its ``s_axis_tkeep`` bit is the most significant one. Every beat but the
last of a packet keeps all its lanes. The last beat keeps its first j lanes,
0 <= j <= 2W/32, so a packet can end with a beat that carries no word.

``s_axis_tready`` is high only while the packet of a grant whose ISSUED verdict
has been given is being received or discarded, and there is room in the
block's payload buffer. The buffer is filled from the ISSUED verdict on, in
packet order, so the packets of several issued grants can be taken ahead of
their bursts.

Payload word i of a burst, in packet order, must be accepted in time. It is
in time when the beat carrying it was accepted at an edge no later than
e_k - M, where k is the burst word holding the word's first bit and e_k is the
edge at which the transmit word holding burst word k's first bit is taken.
M is 16 in XGS-PON and 64 in XG-PON. The first word that is not in time, and
every word after it in the burst, is sent as 0, so the parity and scrambling
are those of the zero words, and the burst's outcome is UNDERRUN. A packet
shorter than ``length`` words also makes the missing words 0 with outcome
UNDERRUN. A packet longer than ``length`` words has its further words
discarded. The rest of every packet whose burst underran, was abandoned or
ended is consumed up to its TLAST and discarded, so the packets of later
grants never slip.

A source that has each packet ready when its grant's ISSUED verdict is given,
and delivers at least 8 x 2W/32 words in every 16 cycles with
``s_axis_tready`` high (counting only those cycles, so a period with
``s_axis_tready`` low does not count), never underruns. The rule counts
words, not beats, because a packet's last beat can carry fewer words or
none.

Grant checks and issue
~~~~~~~~~~~~~~~~~~~~~~

Grants are checked one at a time in the order they were accepted. Grant k,
accepted at edge a(k), is checked at edge c(k), the first edge not earlier
than max(a(k) + 8, v(k-1) + 1) at which ``grant_rsp`` carries no outcome,
where v(k-1) is the edge at which the previous grant's verdict was on
``grant_rsp``. No outcome is given at c(k), also when the grant passes and
gets no verdict there. With u0 as above (computed from the table entry of its
frame and, with ``start_ref`` at 1, from the profile bank active at c(k)), u1
from the profile in force at c(k), and I = u0 - ``lead`` - ``ISSUE_LEAD``, the
checks are, in this order, and the first that holds gives the verdict:

.. list-table::
   :header-rows: 1

   * - Verdict
     - Condition
   * - BAD_FRAME
     - no table entry has the grant's ``sfc_low``, or ``start`` is not below
       its start limit, or ``length`` is 0 or above the upstream frame length
   * - BAD_PROFILE
     - ``profile`` is not below ``PROFILE_COUNT``
   * - LATE
     - I < tau(c(k))
   * - OVERLAP
     - u0 - ``lead`` <= u1(p) + lag(p), or u0 < u0(p) + 8W, where p is the
       last grant issued since the last flush and lag(p) is the lag used for
       p's burst
   * - ISSUED
     - none of the above

The start limit depends on ``start_ref``. With ``start_ref`` at 1 it is the
upstream frame length plus the largest random delay of a serial-number
response, 48 µs of upstream words. With ``start_ref`` at 0 it is the upstream
frame length, as in release 1.0.

.. list-table:: Start limits, in upstream words
   :header-rows: 1

   * - Build
     - Frame length F
     - Largest random delay D
     - Limit, ``start_ref`` = 0
     - Limit, ``start_ref`` = 1
   * - XG-PON
     - 9,720
     - 3,733
     - 9,720
     - 13,453
   * - XGS-PON
     - 38,880
     - 14,930
     - 38,880
     - 53,810

Because grants are checked in the order they were accepted, a grant of frame
n + 1 whose window begins before the end of the window of a burst placed past
the end of frame n is OVERLAP. It is LATE instead when its issue time went by
while that burst waited to be issued.

A burst's ``tx_en`` window has ended from the edge at which the transmit word
holding its bit u1 + lag is taken (in XG-PON, the strobe edge the block
expects from the strobes it has seen).
``LASER_CTRL``, ``ISSUE_LEAD`` and ``PROFILE_COUNT`` are used as in force at
c(k): a write whose APB access completes before c(k) applies to the grant,
one whose access starts after c(k) does not.

A rejected grant's verdict is on ``grant_rsp`` at edge c(k). A grant that
passes is issued, and its ISSUED verdict given, at the first edge v >= c(k)
with tau(v) >= I and no outcome on ``grant_rsp``, while the block holds
fewer than eight issued bursts whose ``tx_en`` window has not ended and
fewer than 32 issued grants wait for their outcome. A grant that passed its
checks but has not been issued by the first edge v with
tau(v) >= u0 - ``lead`` - 4,096 (because the block held eight bursts or 32
grants waiting for their outcome) is rejected LATE at that edge, or at the
next edge free of an outcome, instead. The ``lead`` and ``lag`` in force at c(k),
and the profile bank active at c(k), are used for the grant's burst.
Because the burst window of an issued grant must end before the next one
begins, and each burst begins at least 8W upstream bits after the previous
one, bursts never reorder or overlap.

Responses
~~~~~~~~~

``grant_rsp`` carries ``hbl_grant_rsp_t`` (``tag``, ``status``,
``length_mismatch``) and is valid at an edge with ``grant_rsp_valid`` high.
Every accepted grant gets exactly one verdict, ISSUED or a rejection (LATE,
OVERLAP, BAD_FRAME, BAD_PROFILE or FLUSHED). Every issued grant later gets
exactly one outcome: SENT, UNDERRUN or ABANDONED. ``length_mismatch`` is 1 on
an outcome whose packet did not hold exactly ``length`` words, and 0 on every
verdict. Verdicts come in grant order, outcomes come in grant order, and a
grant's verdict comes before its outcome. When a verdict and an outcome are
due at the same edge, the verdict is given and the outcome follows at a later
edge. An outcome that has waited 8 edges takes the port at the next edge, and
a verdict due at that edge moves to the following one. This is why the
check edge c(k) is defined on what is seen at the port.

The outcome is given once it is final: after the last bit of the burst's
``tx_en`` window has been taken and its packet has been consumed up to TLAST.

Flush and loss of sync
~~~~~~~~~~~~~~~~~~~~~~

Loss of sync, or ``US_CTRL.enable`` written to 0, starts a flush. Let X be
the edge that sampled the first lost receive word (``rx_sd`` low, or the word
completing a run without transitions) or the word that should have carried
the first bit of the PSync whose absence ended sync, or the edge at which the
line-domain write of ``US_CTRL`` took effect. From edge X + 48 on,
``tx_en`` is 0 until a new grant is issued. Every grant accepted and not yet
given a verdict is answered FLUSHED, in order, and every issued grant whose
``tx_en`` window had not ended when the block took the loss is answered
ABANDONED, in order, once its packet has been consumed to TLAST. A burst cut
by the loss sends its bits and ``tx_en`` as usual up to some edge before
X + 48 and 0 from there on. A burst whose window ends between X and X + 48
can end SENT (or UNDERRUN) or ABANDONED, and the ABANDONED outcome is given
exactly when its ``tx_en`` was cut or never rose. A grant accepted before X + 48 may be flushed or
checked. ``grant_req_ready`` is low during the flush. The flush ends when
every flushed grant has had its verdict.

A line reset cancels every grant and packet without a response. While the
line domain is in reset ``tx_en``, ``grant_req_ready``, ``grant_rsp_valid``
and ``s_axis_tready`` are 0. ``line_active`` tells the framing sublayer that
this happened. After it rises again the source starts with a new packet and
forgets the grants it had submitted.

When the line clock stops, ``tx_en`` is forced to 0 from the APB domain,
without waiting for a line clock edge, within 32 ``pclk`` cycles of the last
line clock edge, and ``CDC_STATUS.line_stopped`` and the sticky
``CDC_STATUS.stopped`` are set. A stop loses the block's time base, so it is
taken as loss of signal: from the first line clock edge after the clock
resumes, the receive words count as lost (as if ``rx_sd`` were low) until
the force is released, which is when the line clock has run again for 64
``pclk`` cycles. The flush that this loss starts has ended by then. The
clock-stop detector is reset by the line reset, not by ``presetn``, so an APB
reset does not lift the force. ``tx_data`` holds the word of the last edge
while the clock is stopped, because no word is taken without the clock. The
time of day does not advance while the clock is stopped.

Burst profiles
~~~~~~~~~~~~~~

The profile table has two banks of ``profiles`` entries. Each entry holds a
64-bit preamble pattern, a repeat count and a 64-bit delimiter. Software
writes and reads the shadow bank at ``PROFILE_BASE`` and makes it active by
writing ``PROFILE_BANK.commit``. The previously active bank becomes the
shadow bank, with the contents it had. A grant uses the bank active at its
check edge c(k). A commit whose APB access completes before c(k) applies to
the grant; one whose access starts after c(k) does not.

A checked grant refers to its bank from c(k) until its response is final (a
rejection or an outcome). While any grant refers to the shadow bank,
``PROFILE_BANK.pending`` reads 1, and writes to the shadow bank and commits
are ignored without an error, so software reads ``pending`` as 0 before it
writes the shadow bank.

Time of day
-----------

The time-of-day unit keeps a local time as seconds (48 bits), nanoseconds
(30 bits, 0 to 999,999,999) and a fraction of a nanosecond in units of
2^-44 ns. At every line clock edge it adds the increment ``TOD_INCR``, a
48-bit value in units of 2^-44 ns, carrying into the seconds when the
nanoseconds reach 10^9. The reset value of the increment is the nominal line
clock period, rounded to the nearest unit:

.. list-table::
   :header-rows: 1

   * - Build
     - Line clock
     - ``TOD_INCR`` reset value
   * - W = 32
     - 311.04 MHz
     - 0x3370B96A673E (3.2150205761 ns)
   * - W = 64
     - 155.52 MHz
     - 0x66E172D4CE7C (6.4300411523 ns)

The rounding error drifts by less than 0.25 ns a day at either clock.

Let t(e) be the time, fraction included, as ``tod_sec`` and ``tod_ns`` show
it at edge e. Normally t(e + 1) = t(e) + ``TOD_INCR``. Software changes the
time with three commands of ``TOD_CTRL``, each applied at one edge, so each
is atomic against the APB crossing:

.. list-table::
   :header-rows: 1

   * - Command
     - Effect at the edge e at which it is applied
   * - ``rate``
     - the staged increment ``TOD_INCR`` becomes the one in force; it is
       first added at edge e
   * - ``set``
     - t(e + 1) is ``TOD_SET_SEC`` and ``TOD_SET_NS`` with a zero fraction
   * - ``step``
     - t(e + 1) = t(e) + increment + ``TOD_STEP`` ns, where ``TOD_STEP`` is a
       signed value of magnitude at most 999,999,000, so at most one carry
       or borrow results, with the carry or borrow across
       the second taken into the seconds (modulo 2^48)

A write that sets both ``set`` and ``step`` applies the set only. A write that
sets both ``arm`` and ``disarm`` clears ``done`` and ``missed``, takes
``TOD_CAP_SFC`` and leaves the capture disarmed. ``rate`` can
be combined with either. The staged registers can be written at any time and
take effect only through these commands.

``pps`` is 1 at exactly the edges at which ``tod_sec`` is one more, modulo
2^48, than at the previous edge because the nanoseconds carried, whether by the increment or by
a step. A set never raises ``pps``, and a step that moves the time back
across a second boundary does not either.

Capture
~~~~~~~

Software writes a superframe count to ``TOD_CAP_SFC`` and arms the capture
with ``TOD_CTRL.arm``, which also clears ``done`` and ``missed`` and takes
the value of ``TOD_CAP_SFC`` that the capture compares with. A later write
to ``TOD_CAP_SFC`` applies at the next arm. A frame whose PSync edge comes
after the arm's APB access completes is compared. A frame whose SFC is
decoded before the arm's access starts is not. While armed,
each frame received in sync whose SFC passes HEC is compared with it:

- When the SFC equals ``TOD_CAP_SFC``, the time of its PSync's first bit is
  committed to ``TOD_CAP_SEC``, ``TOD_CAP_NS`` and ``TOD_CAP_FRAC``,
  ``TOD_CAP_STATUS.done`` is set, the capture is disarmed and TOD_CAPTURE is
  raised.
- When the SFC lies past it, (SFC - ``TOD_CAP_SFC``) modulo 2^51 being 1 to
  2^50, ``missed`` is set, the capture is disarmed and TOD_CAPTURE is raised.
  This happens at the first valid SFC after a jump past the programmed
  superframe, and at the first valid SFC after that superframe's own frame
  failed HEC.

Loss of sync while armed also sets ``missed``, disarms and raises
TOD_CAPTURE. A frame is compared once its SFC is decoded, within 64 line
cycles after the edge that sampled its PSync's first bit, so a loss of sync
declared within those 64 cycles after the programmed superframe's PSync can
end the capture either done or missed.

The committed time is t(e) + floor(d x increment / W), in units of 2^-44 ns,
with the carry into the nanoseconds and seconds, where e is the edge that
sampled the receive word holding the PSync's first bit, d is the frame's
arrival offset as for the frame arrival T, and the increment is the one added
at edge e. It is the time at which that bit crossed the receive port, and it
is exact when no command of ``TOD_CTRL`` takes effect from 64 cycles before
edge e to 64 cycles after it. The committed values are held until the next
arm, so software reads a consistent set without a snapshot.

A line reset sets the time to 0, the increment to its reset value and
disarms the capture. An APB reset leaves the time of day running and the
capture armed.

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

``ID`` holds a fixed block identifier and the release number of the block
(1.2.1), and ``BUILD`` holds the configuration the block was built with.
Software reads both before it programs anything else, because the release
number changes whenever the register map or the behaviour at the ports does.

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
     - 0x48420121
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
     - 0x00003120, see ``psync_dist``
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
   * - 0x180 to 0x1CC
     - counters
     - RO
     - line
     - 0
   * - 0x200
     - ``US_CTRL``
     - RW
     - line
     - 0
   * - 0x204
     - ``EQ_DELAY``
     - RW
     - line
     - 0
   * - 0x208
     - ``RESPONSE_TIME``
     - RW
     - line
     - 0x000550CD
   * - 0x20C
     - ``LASER_CTRL``
     - RW
     - line
     - 0x00400040
   * - 0x210
     - ``ISSUE_LEAD``
     - RW
     - line
     - 0x00002000
   * - 0x214
     - ``PROFILE_COUNT``
     - RW
     - line
     - build
   * - 0x218
     - ``US_STATUS``
     - RO
     - line
     - 0
   * - 0x21C
     - ``PROFILE_BANK``
     - RW
     - line
     - 0
   * - 0x300
     - ``TOD_CTRL``
     - WO
     - line
     - 0
   * - 0x304
     - ``TOD_SEC_LO``
     - RO
     - line
     - 0
   * - 0x308
     - ``TOD_SEC_HI``
     - RO
     - line
     - 0
   * - 0x30C
     - ``TOD_NS``
     - RO
     - line
     - 0
   * - 0x310
     - ``TOD_INCR_LO``
     - RW
     - line
     - build
   * - 0x314
     - ``TOD_INCR_HI``
     - RW
     - line
     - build
   * - 0x318
     - ``TOD_SET_SEC_LO``
     - RW
     - line
     - 0
   * - 0x31C
     - ``TOD_SET_SEC_HI``
     - RW
     - line
     - 0
   * - 0x320
     - ``TOD_SET_NS``
     - RW
     - line
     - 0
   * - 0x324
     - ``TOD_STEP``
     - RW
     - line
     - 0
   * - 0x328
     - ``TOD_CAP_SFC_LO``
     - RW
     - line
     - 0
   * - 0x32C
     - ``TOD_CAP_SFC_HI``
     - RW
     - line
     - 0
   * - 0x330
     - ``TOD_CAP_STATUS``
     - RO
     - line
     - 0
   * - 0x334
     - ``TOD_CAP_SEC_LO``
     - RO
     - line
     - 0
   * - 0x338
     - ``TOD_CAP_SEC_HI``
     - RO
     - line
     - 0
   * - 0x33C
     - ``TOD_CAP_NS``
     - RO
     - line
     - 0
   * - 0x340
     - ``TOD_CAP_FRAC``
     - RO
     - line
     - 0
   * - 0x400 + 0x20 p
     - ``PROFILE_BASE``, profile p
     - RW
     - line
     - 0

Unused bits read 0 and are ignored on write.

.. list-table:: Fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``ID``
     - 3:0
     - ``patch``
     - release patch number, 1
   * - ``ID``
     - 7:4
     - ``minor``
     - release minor number, 2
   * - ``ID``
     - 15:8
     - ``major``
     - release major number, 1
   * - ``ID``
     - 31:16
     - ``block``
     - block identifier, 0x4842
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
   * - ``CDC_STATUS``
     - 3
     - ``line_stopped``
     - the line clock has stopped and ``tx_en`` is forced to 0 (RO)
   * - ``CDC_STATUS``
     - 4
     - ``stopped``
     - the line clock has stopped since this bit was last cleared; write 1
       to clear; an APB reset clears it, and it is set again while the force
       lasts
   * - ``SYNC_CTRL``
     - 0
     - ``compat``
     - 1 selects compatibility (bit-slip) mode
   * - ``SYNC_CTRL``
     - 6:4
     - ``psync_dist``
     - PSync match distance, reset 2 or the build maximum where that is
       smaller; a larger value than the build maximum is stored as the
       maximum
   * - ``SYNC_CTRL``
     - 10:8
     - ``confirm_count``
     - matches at the expected position needed for sync, reset 1; 0 reads back
       as 0 and acts as 1
   * - ``SYNC_CTRL``
     - 15:12
     - ``loss_count``
     - consecutive missing PSyncs for loss of frame, reset 3; 0 reads back as
       0 and acts as 1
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
     - a valid PON-ID has been stored since the line reset, captured with the
       upper bits
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - 18:0
     - events
     - see the event table
   * - ``BER_INTERVAL``
     - 15:0
     - ``frames``
     - interval length in frames, reset 8,000 (one second)
   * - ``SF_SET``, ``SF_CLEAR``, ``SD_SET``, ``SD_CLEAR``
     - 31:0
     - ``threshold``
     - error count of an interval at which signal fail or signal degrade
       sets or clears, as described under Statistics
   * - ``STATS_STATUS``
     - 0, 1
     - ``sf``, ``sd``
     - signal fail, signal degrade
   * - ``SNAPSHOT``
     - 0
     - ``take``
     - write 1 to copy every counter; reads 0
   * - ``US_CTRL``
     - 0
     - ``enable``
     - grants are accepted; writing 0 flushes the upstream path
   * - ``EQ_DELAY``
     - 22:0
     - ``eq_delay``
     - equalization delay in line bits; a value above ``max_eqd_frames``
       times 1,244,160 is stored as that maximum
   * - ``RESPONSE_TIME``
     - 19:0
     - ``response``
     - delay from the PSync arrival to the upstream frame in line bits
       before equalization, reset 348,365 (35 µs)
   * - ``LASER_CTRL``
     - 11:0, 27:16
     - ``lead``, ``lag``
     - upstream bits of ``tx_en`` before the first and after the last bit
       of a burst, reset 64 each
   * - ``ISSUE_LEAD``
     - 19:0
     - ``issue_lead``
     - upstream bits from the issue of a grant to the start of its
       ``tx_en`` window, reset 8,192; a value below 4,096 is stored as 4,096
   * - ``PROFILE_COUNT``
     - 3:0
     - ``count``
     - profiles in use, reset the build's ``profiles``; 0 is stored as 1
       and a value above the build's as the build's
   * - ``US_STATUS``
     - 15:0
     - ``queued``
     - grants accepted and not yet given a verdict
   * - ``PROFILE_BANK``
     - 0
     - ``active``
     - the active bank (RO)
   * - ``PROFILE_BANK``
     - 1
     - ``pending``
     - a grant still refers to the shadow bank (RO)
   * - ``PROFILE_BANK``
     - 8
     - ``commit``
     - write 1 to make the shadow bank active; reads 0
   * - ``TOD_CTRL``
     - 0, 1, 2, 3, 4
     - ``set``, ``step``, ``rate``, ``arm``, ``disarm``
     - write 1 to apply a command; ``disarm`` stops an armed capture
       without setting ``missed``
   * - ``TOD_SEC_LO``, ``TOD_SEC_HI``, ``TOD_NS``
     - 31:0, 15:0, 29:0
     - time
     - the current time; reading ``TOD_SEC_LO`` captures the other two,
       which the next reads return
   * - ``TOD_INCR_LO``, ``TOD_INCR_HI``
     - 31:0, 15:0
     - ``incr``
     - staged increment, 2^-44 ns units; reads return the staged value
   * - ``TOD_SET_SEC_LO``, ``TOD_SET_SEC_HI``, ``TOD_SET_NS``
     - 31:0, 15:0, 29:0
     - staged time
     - loaded by ``TOD_CTRL.set``; a nanosecond value above 999,999,999 is
       stored as 999,999,999
   * - ``TOD_STEP``
     - 31:0
     - ``step``
     - staged signed step in ns, two's complement; a magnitude above
       999,999,000 is stored as 999,999,000 with its sign
   * - ``TOD_CAP_SFC_LO``, ``TOD_CAP_SFC_HI``
     - 31:0, 18:0
     - ``sfc``
     - superframe to capture
   * - ``TOD_CAP_STATUS``
     - 0, 1, 2
     - ``armed``, ``done``, ``missed``
     - capture state
   * - ``TOD_CAP_SEC_LO``, ``TOD_CAP_SEC_HI``, ``TOD_CAP_NS``
     - 31:0, 15:0, 29:0
     - captured time
     - held until the next arm
   * - ``TOD_CAP_FRAC``
     - 31:0
     - ``frac``
     - fraction bits 43 to 12 of the captured time

.. list-table:: Profile registers, at ``PROFILE_BASE`` + 0x20 p for p below the build's ``profiles``
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Meaning
   * - 0x00
     - ``PREAMBLE_HI``
     - 31:0
     - preamble pattern bits 63 to 32
   * - 0x04
     - ``PREAMBLE_LO``
     - 31:0
     - preamble pattern bits 31 to 0
   * - 0x08
     - ``REPEATS``
     - 7:0
     - preamble repeat count
   * - 0x0C
     - ``DELIMITER_HI``
     - 31:0
     - delimiter bits 63 to 32
   * - 0x10
     - ``DELIMITER_LO``
     - 31:0
     - delimiter bits 31 to 0

These registers reach the shadow bank. Both banks are 0 after a line reset
and bank 0 is active.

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
   * - 0x1AC
     - ``US_SENT``
     - SENT outcomes
   * - 0x1B0
     - ``US_UNDERRUN``
     - UNDERRUN outcomes
   * - 0x1B4
     - ``US_ABANDONED``
     - ABANDONED outcomes
   * - 0x1B8
     - ``US_LATE``
     - LATE verdicts
   * - 0x1BC
     - ``US_OVERLAP``
     - OVERLAP verdicts
   * - 0x1C0
     - ``US_BAD_FRAME``
     - BAD_FRAME verdicts
   * - 0x1C4
     - ``US_BAD_PROFILE``
     - BAD_PROFILE verdicts
   * - 0x1C8
     - ``US_FLUSHED``
     - FLUSHED verdicts
   * - 0x1CC
     - ``US_LENGTH_MISMATCH``
     - outcomes with ``length_mismatch``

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
   * - 15
     - US_REJECT
     - a LATE, OVERLAP, BAD_FRAME or BAD_PROFILE verdict is given
   * - 16
     - US_UNDERRUN
     - an UNDERRUN outcome is given
   * - 17
     - US_LENGTH_MISMATCH
     - an outcome with ``length_mismatch`` is given
   * - 18
     - TOD_CAPTURE
     - a capture is committed or missed

Software header
~~~~~~~~~~~~~~~

``sw/hbl_onu_phy_regs.h`` gives the offsets, field masks and shifts of this
map for C.

Subsystem hbl_onu
-----------------

``hbl_onu`` joins ``hbl_onu_phy`` to the framing sublayer ``hbl_xgtc``. The
PHY's delivered XGTC frame feeds the framing sublayer, which parses the
header, keeps this ONU's PLOAM messages for software and delivers the XGEM
frames of enabled ports on an AXI4-Stream master, with the payload of
encrypted frames decrypted. Upstream, the framing sublayer turns this ONU's
allocations into the PHY's grant descriptors, fetches the data of every issued
grant from the SDU source and builds the grant's XGTC burst on the PHY's
payload stream. The PHY's grant, response and payload ports stay inside
``hbl_onu``. ``hbl_onu_phy`` keeps its own ports and can still be used alone.

``hbl_onu`` and ``hbl_xgtc`` take the PHY's ``Cfg`` parameter and three type
parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Use
   * - ``Cfg``
     - ``hbl_pkg::HBL_CFG_XGSPON_W64``
     - build configuration
   * - ``xgem_tuser_t``
     - ``hbl_xgtc_pkg::hbl_xgem_tuser_t``
     - TUSER of the XGEM stream
   * - ``sdu_req_t``
     - ``hbl_xgtc_pkg::hbl_sdu_req_t``
     - SDU source request
   * - ``sdu_tuser_t``
     - ``hbl_xgtc_pkg::hbl_sdu_tuser_t``
     - TUSER of the SDU stream

The framing sublayer's fields of ``hbl_cfg_t`` size its tables and queues.

.. list-table::
   :header-rows: 1

   * - Field
     - Range
     - Shipped builds
     - Meaning
   * - ``alloc_ids``
     - 2 to 32
     - 16
     - entries of the Alloc-ID table, one for each T-CONT
   * - ``xgem_ports``
     - 4 to 128
     - 64
     - entries of the Port-ID table
   * - ``max_allocs``
     - ``max_grants`` to 128
     - 64
     - allocations of one frame that the allocation queue holds
   * - ``ploam_rx_depth``
     - 2 to 16
     - 8
     - messages in the PLOAM receive FIFO
   * - ``ploam_tx_depth``
     - 1 to 8
     - 4
     - messages in the PLOAM transmit FIFO

Subsystem ports
~~~~~~~~~~~~~~~

The line, SerDes, time-of-day and APB ports behave as the PHY's ports of the
same name, except that ``paddr`` has 13 bits.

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
     - line-domain reset of both blocks, active low
   * - ``line_active``
     - out
     - 1
     - line
     - low while the line domain is in reset, as the PHY's
   * - ``rx_data``, ``rx_sd``, ``rx_slip``
     - in, in, out
     - W, 1, 1
     - line
     - SerDes receive, as the PHY's
   * - ``tx_data``, ``tx_en``, ``tx_strobe``
     - out, out, in
     - W, W, 1
     - line
     - SerDes transmit, as the PHY's
   * - ``pps``, ``tod_sec``, ``tod_ns``
     - out
     - 1, 48, 30
     - line
     - time of day, as the PHY's
   * - ``m_xgem_tvalid``
     - out
     - 1
     - line
     - XGEM stream beat valid; there is no TREADY
   * - ``m_xgem_tdata``
     - out
     - W
     - line
     - XGEM frame payload in clear, first byte in bits W-1 to W-8
   * - ``m_xgem_tkeep``
     - out
     - W/8
     - line
     - one bit for each byte, bit W/8-1 for the first byte
   * - ``m_xgem_tlast``
     - out
     - 1
     - line
     - last beat of an XGEM frame
   * - ``m_xgem_tuser``
     - out
     - 106
     - line
     - ``xgem_tuser_t``, on every beat of a frame
   * - ``sdu_req_valid``
     - out
     - 1
     - line
     - SDU source request valid
   * - ``sdu_req_ready``
     - in
     - 1
     - line
     - SDU source request ready
   * - ``sdu_req``
     - out
     - struct
     - line
     - T-CONT index and byte budget (``sdu_req_t``)
   * - ``s_sdu_tvalid``
     - in
     - 1
     - line
     - SDU stream valid
   * - ``s_sdu_tready``
     - out
     - 1
     - line
     - SDU stream ready
   * - ``s_sdu_tdata``
     - in
     - 2W
     - line
     - SDU stream data, first byte in bits 2W-1 to 2W-8
   * - ``s_sdu_tkeep``
     - in
     - 2W/8
     - line
     - one bit for each byte
   * - ``s_sdu_tlast``
     - in
     - 1
     - line
     - last beat of an allocation's answer
   * - ``s_sdu_tuser``
     - in
     - struct
     - line
     - occupancy or fragment descriptor (``sdu_tuser_t``)
   * - ``dying_gasp``
     - in
     - 1
     - line
     - power failure indication for the upstream header
   * - ``pclk``, ``presetn``
     - in
     - 1 each
     -
     - APB clock and APB-domain reset of both blocks
   * - ``paddr``
     - in
     - 13
     - APB
     - byte address; bit 12 selects the framing sublayer, bits 1:0 are
       ignored
   * - ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 1, 1, 1, 32, 4, 3
     - APB
     - APB4 request, as the PHY's
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB
     - APB4 response of the selected block
   * - ``irq``
     - out
     - 1
     - APB
     - OR of both blocks' interrupts, level, active high

.. list-table:: ``hbl_xgem_tuser_t`` (106 bits, listed from the most significant field)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``port_id``
     - 16
     - XGEM Port-ID of the frame
   * - ``key_index``
     - 2
     - key index from the XGEM header, passed through
   * - ``options``
     - 18
     - options field from the XGEM header
   * - ``lf``
     - 1
     - last fragment of an SDU
   * - ``omci``
     - 1
     - the Port-ID table marks the port as the OMCI port
   * - ``errored``
     - 1
     - a byte of the frame came from an uncorrectable codeword, or the frame
       was cut by truncation
   * - ``sfc``
     - 51
     - SFC of the XGTC frame that carried the XGEM frame
   * - ``hdr_word``
     - 16
     - position of the XGEM header in the XGTC frame, in 4-byte words
       from 0

Subsystem clocks and resets
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The subsystem has the PHY's two clock domains. ``rst_line_n`` resets the line
domain of both blocks, and each block releases it through a reset
synchronizer of its own on ``clk_line``. ``presetn`` resets the APB domain of
both blocks.

A line reset restarts the line logic of both blocks. Every line-domain
register of the framing sublayer returns to its reset value, so the ONU-ID is
unassigned, the Alloc-ID and Port-ID tables are empty, the PLOAM receive FIFO
is empty, the key slots are cleared and the counters are 0. A frame in
progress is abandoned. While the line domain is in reset ``m_xgem_tvalid``,
``sdu_req_valid`` and ``s_sdu_tready`` are 0, and the PHY's outputs hold the
values given for ``hbl_onu_phy``. The PHY delivers no frame until it has found
sync again, long after both blocks have left reset, so the framing sublayer
never sees part of a frame that began before the reset.

Upstream, a line reset empties the allocation queue, the descriptor FIFO,
the verdicts and bursts that the framer holds and the PLOAM transmit FIFO,
and clears the staged PLOAM message and delay, both serial-number pairs and
the FEC flags. The PHY drops its queued and issued grants in the
same reset, so no grant, verdict, outcome or payload beat crosses it, and no
burst is sent until software has written the tables again and a new
bandwidth map has been received. What the SDU source must do is given under
Line reset and flush in the upstream framer's section.

An APB reset returns both APB slaves and their clock crossings to reset. The
line domain of both blocks keeps running with its configuration, the key slots
included, and the interrupt status of both is kept. ``irq`` is 0 while
``presetn`` is low. Upstream, grants, bursts and SDU requests go on unchanged
through an APB reset, and the PLOAM transmit FIFO, the serial-number pairs and
the counters are kept. A PLOAM send or any other write cut by the APB reset is
applied at most once, by the rules of the APB access section.

APB address map
~~~~~~~~~~~~~~~

``paddr`` bit 12 selects the block. With bit 12 at 0 an access reaches the
PHY's registers at the offsets of its register map. With bit 12 at 1 it
reaches the framing sublayer's registers at 0x1000 plus the offsets of the
framing sublayer's register map. Each block has its own clock crossing and
its own ``CDC_STATUS`` register and answers by the rules of its own APB
access section. A line reset makes accesses to the line-domain registers of
both blocks end with PSLVERR. ``irq`` is the OR of the two blocks'
interrupts, each already in the ``pclk`` domain.

Framing sublayer
----------------

The framing sublayer follows the XGTC frame that the PHY delivers, at its
byte positions, without backpressure. The HLend gives the length of the
bandwidth map and the number of PLOAM messages. The header is cut into
allocation structures and PLOAM messages, and the payload after it is
delineated into XGEM frames. PLOAM messages addressed to this ONU or to
every ONU are kept in a receive FIFO that software reads. XGEM frames of
ports enabled in the Port-ID table leave on the XGEM stream. Upstream, the
bandwidth map's allocations for the Alloc-IDs in the Alloc-ID table are
grouped into bursts, each burst becomes one grant descriptor for the PHY,
and the upstream framer builds the packet of every grant that the PHY
issues from the SDU source's data and the PLOAM transmit FIFO. The payload
of encrypted XGEM frames is decrypted before it leaves, with keys that
software loads. Activation, ranging, key exchange and the processing of
PLOAM messages are left to software.

The field layouts follow ITU-T G.987.3, 10-Gigabit-capable passive optical
networks (XG-PON): Transmission convergence (TC) layer specification, clause
8 (XGTC framing), clause 9 (XGEM framing and delineation) and clause 10.4
(scrambling). ITU-T G.9807.1, 10-Gigabit-capable symmetric passive optical
network (XGS-PON), Annex C, uses the same formats for XGS-PON, with the
differences given under PON modes.

PON modes
~~~~~~~~~

The PON mode is ``Cfg.mode``. XG-PON follows G.987.3, and XGS-PON follows
G.9807.1 Annex C, which changes the rules in the table below. Every other rule
of the framing sublayer holds in both modes. An upstream word is 4 bytes at
the upstream line rate, the unit of the grant descriptor's ``start`` and
``length``. F is the upstream frame length in words, 9,720 in XG-PON and
38,880 in XGS-PON. The functions named are those of ``hbl_xgtc_pkg`` and
``hbl_pkg``, and the sections below use U and A for the first two rows.

.. list-table::
   :header-rows: 1
   :widths: 26 24 30 20

   * - Rule
     - XG-PON
     - XGS-PON
     - Basis
   * - unit of StartTime and GrantSize, U (``map_unit_words``)
     - 1 upstream word
     - 4 upstream words (a 16-byte block)
     - G.987.3 clause 8.1, G.9807.1 clause C.8.1.1.2
   * - XGEM alignment, A (``xgem_align_bytes``), and the padding to it
     - 4 bytes, 0 to 3 padding bytes of 0x55
     - 8 bytes, 0 to 7 padding bytes of 0x55
     - 4 bytes: G.987.3 clause 9.1. 8 bytes and the value 0x55: reading
   * - end of the downstream payload (``payload_end_word``)
     - word 33,858, the end of the frame
     - word 33,857, which holds the 4-byte FS trailer
     - G.9807.1 clause C.8.1.1.5
   * - remainder at the end of the downstream payload
     - 4 bytes when the XGEM frames leave them, skipped
     - none, the payload being a whole number of 8-byte units
     - follows from the rows above
   * - smallest XGEM frame and the end of the upstream fill
     - 8 bytes (PLI 0). A remainder of 4 bytes is sent as zeros.
     - 8 bytes (PLI 0). The budget leaves no remainder.
     - reading
   * - largest PLI of an idle frame in the upstream fill
     - 16,380
     - 16,376
     - reading
   * - SDU budget of an allocation of GrantSize G with a DBRu
     - 4 G - 4 bytes, all of the allocation after the DBRu
     - 16 G - 8 bytes, the last 4 bytes of the allocation sent as zeros
     - reading
   * - largest serial-number delay (``max_random_delay_words``, 48 µs)
     - 3,733 upstream words
     - 14,930 upstream words
     - reading

A clause in the last column is the clause of the recommendation that states
the rule. A reading is this block's own rule where the recommendation's text
was not at hand to settle it. The 8-byte alignment and the padding value
0x55 are those of the XGS-PON test vectors of a public implementation (the
PON tests of the intel-ipsec-mb library), and the rows after them follow
from the alignment. The full text of the clauses named was not at hand
either when this section was written. Of them, only the 16-byte unit of
StartTime and GrantSize was checked, against a public XGS-PON simulation
model, which uses the same unit.

Field layouts
~~~~~~~~~~~~~

Bytes and bits are placed as in the line format, so a field's first byte is
the earliest and its most significant bit the first sent. Every HEC is the
BCH(63,51) code with an overall parity bit that the PSBd uses. The 32-bit
HLend and upstream XGTC header use the same code shortened to 32 bits.

.. list-table::
   :header-rows: 1

   * - Structure
     - Bytes
     - Fields, most significant first (bits)
     - Check
   * - HLend
     - 4
     - BWmap length 11, PLOAM count 8, HEC 13
     - HEC, shortened to 32 bits
   * - allocation structure
     - 8
     - Alloc-ID 14, DBRu flag 1, PLOAMu flag 1, StartTime 16, GrantSize
       16, FWI 1, burst profile 2, HEC 13
     - HEC
   * - PLOAM message
     - 48
     - ONU-ID 10 in the low bits of bytes 0 and 1, message type 8,
       sequence number 8, content 288, MIC 64
     - MIC, checked by software
   * - XGEM header
     - 8
     - PLI 14, key index 2, XGEM Port-ID 16, options 18, LF 1, HEC 13
     - HEC
   * - upstream XGTC header
     - 4
     - ONU-ID 10, Ind 9, HEC 13
     - HEC, shortened to 32 bits
   * - DBRu
     - 4
     - BufOcc 24 in 4-byte words, CRC-8 8
     - CRC-8, x^8 + x^2 + x + 1
   * - XGTC trailer
     - 4
     - BIP-32 over every word of the burst before it
     -
   * - FS trailer (XGS-PON, downstream)
     - 4
     - last word of the downstream frame, word 33,857
     - not read

The Ind field carries the PLOAM queue status in bit 8, reserved bits 7 to 1
and dying gasp in bit 0.

The downstream XGTC frame is the HLend, then the bandwidth map of BWmap
length allocation structures, then PLOAM count PLOAM messages, then the
payload up to word ``payload_end_word`` of the 135,432-byte frame, and in
XGS-PON the FS trailer. The header is 4 + 8N + 48P bytes and always fits the
frame. XGEM frames never span XGTC frames. Each XGEM frame is its 8-byte
header and a payload of PLI bytes padded to a multiple of A bytes with bytes
of 0x55. A remainder of fewer than 8 bytes at the end of the payload can
hold no header and is skipped. An XGEM frame with Port-ID 0xFFFF is an idle
frame. StartTime and GrantSize count units of U upstream words, and
StartTime 0xFFFF chains an allocation to the burst opened by the allocation
structure just before it.

Downstream frame parsing
~~~~~~~~~~~~~~~~~~~~~~~~

The frame parser follows each XGTC frame delivered by the PHY by word
position. It decodes the HLend, cuts the header that follows into 8-byte units
and passes the rest of the frame on as payload, realigned so that its first
word starts a beat. The PLOAM receive FIFO keeps the PLOAM messages addressed
to this ONU for software. Byte and bit order are those of the PHY's line
format, and word k of the XGTC frame is its bytes 4k to 4k + 3. The layouts
are those of G.987.3, clause 8, which G.9807.1 Annex C keeps for XGS-PON
and ends with the FS trailer.

HLend
^^^^^

The frame starts with the 4-byte HLend (see Field layouts). The HEC is the
code of the PSBd structures shortened to 32 bits. The 19 field bits are
preceded by 32 zero bits to form the 51-bit field of the BCH(63,51) codeword,
and the parity bit makes the XOR of the 32 HLend bits zero. The HLend is
decoded as the PSBd structures are, within two bit errors. A frame is accepted
when all of the following hold:

- the HEC decodes valid,
- no correction falls in the 32 leading zero bits (such a correction can only
  come from four or more errors),
- codeword 0 of the frame, which holds the HLend, is not uncorrectable.

The last rule applies even when the HEC decodes valid, because an HEC in an
uncorrectable codeword can decode to wrong lengths, and every field position
of the frame depends on them. A frame that is not accepted is dropped whole.
No frame record, unit or payload beat of it is given.

An accepted frame gives one frame record with the frame's SFC and the
decoded BWmap length and PLOAM count. It comes at
least one cycle before the first unit or payload beat of the frame, and after
the last unit or payload beat of the frame before.

Header units
^^^^^^^^^^^^

The header after the HLend is N allocation structures of 8 bytes, then P PLOAM
messages of 48 bytes. The parser passes it on as N + 6P units of 8 bytes, in
order, to the bandwidth map and the PLOAM receive FIFO. Unit u holds words
2u + 1 and 2u + 2 of the frame. Units 0 to N - 1 are allocation structures
and the rest are PLOAM messages, six units each. Every unit carries a first
mark (set on every allocation structure and on the first unit of a PLOAM
message), a last mark (set on every allocation structure, on the sixth unit
of a PLOAM message and on a unit that closes a truncated frame) and an
errored mark (set when a byte of the unit came from an uncorrectable
codeword, or when the unit closes a truncated frame).

At most one unit is given a cycle. At W = 64 the units of a frame can follow
each other on every cycle, and at W = 32 on every second cycle. The header
always fits the frame, since the largest header HLend can describe is 28,620
bytes.

Payload
^^^^^^^

The payload is every word of the frame from word 2(N + 6P) + 1 to word
``payload_end_word`` - 1, which is word 33,857 in XG-PON and 33,856 in
XGS-PON. The XGS-PON FS trailer in word 33,857 is dropped, and it is neither
passed on nor checked. The parser passes the payload on to XGEM receive in
beats of W/32 words, realigned so that the first payload word starts a
beat. At W = 64 the payload starts in the second word of an input beat, so
each payload beat joins the second word of one input beat and the first
word of the next. In XG-PON the last payload word of the frame then leaves
alone one cycle after the frame's last beat. In XGS-PON it is the first word
of the frame's last beat and completes the last payload beat, which keeps
both lanes. The first and last beats of the frame's payload are marked, and
the first carries the word position of the first payload word in the XGTC
frame (``start_word``). Each lane of a beat has a keep bit and an errored
bit (``pay_errored``), set when the lane's word came from an uncorrectable
codeword. Every beat but the last keeps all its lanes, and the last keeps its
first lanes. The last beat of a truncated frame's payload is marked
``truncated``.

A payload beat and a unit are never given in the same cycle, and the payload
of a frame starts only after its last unit.

The latency is fixed. The frame record is given 6 cycles after the frame's
first beat. A unit or payload beat is given 7 cycles after the input beat that
holds its last word. At W = 64 the second word of a frame's last beat, when
it is payload or part of a cut unit, is given alone 8 cycles after that
beat. In a whole XGS-PON frame that word is the FS trailer, so no beat is
given in that cycle, and the last payload beat leaves 7 cycles after the
frame's last beat. At W = 32 the trailer's beat gives nothing, and the last
payload beat leaves 7 cycles after the beat before it. Every accepted frame that is not truncated has a payload of at least 26,703
words in XG-PON and 26,702 words in XGS-PON.

Events
^^^^^^

.. list-table:: Frame parser events, one pulse per frame
   :header-rows: 1

   * - Event
     - Raised when
   * - ``frame_ok``
     - a frame is accepted
   * - ``hlend_corrected``
     - a frame is accepted and its HLend was not a codeword as received
   * - ``hlend_fail``
     - a frame is not accepted

Errors and truncation
^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - HLend with 1 or 2 bit errors
     - corrected, frame accepted, ``hlend_corrected``
   * - HLend with 3 bit errors, or a correction in the zero bits
     - frame dropped whole, ``hlend_fail``
   * - codeword 0 uncorrectable
     - frame dropped whole, ``hlend_fail``
   * - any other uncorrectable codeword
     - every unit with a byte of it has ``errored`` set, and every payload
       lane with a word of it has its ``pay_errored`` bit set
   * - frame truncated in the header
     - the units that arrived whole are given, then the cut unit with its
       first word and a second word of 0, with ``last`` and ``errored`` set;
       no payload beat is given
   * - frame truncated in the payload
     - the payload ends with ``last`` and ``truncated`` on a beat that holds
       the last word that arrived

A truncated frame ends at a codeword boundary, on an even word. Units start
on odd words, so a cut in the header always leaves a unit with its first
word only, which is the unit that closes the frame. When the cut unit belongs
to an allocation structure, the closing unit has ``first`` set as well. When
it belongs to a PLOAM message, the message ends with that unit and has fewer
than six.

PLOAM receive FIFO
~~~~~~~~~~~~~~~~~~

The PLOAM receive FIFO holds whole PLOAM messages of the downstream frames for
software, each with its errored mark and the SFC of its frame. It holds
``Cfg.ploam_rx_depth`` messages, 8 in the shipped builds.

A message is addressed to this ONU when its ONU-ID is the broadcast ONU-ID
0x3FF, or when ``onu_id_valid`` is set and its ONU-ID equals ``onu_id``. The
ONU-ID is bits 9 to 0 of the message's first two bytes, and the six bits above
it are not compared. ``onu_id`` and ``onu_id_valid`` are sampled on the
message's first unit. Messages not addressed to this ONU are ignored and not
counted.

An addressed message is stored when the FIFO holds fewer than
``Cfg.ploam_rx_depth`` messages at its first unit, and dropped otherwise, with
``dropped_full`` raised on its last unit. A pop during the message does not
save it. A stored message becomes visible, in ``count`` and at the head, on
the cycle after its last unit, and messages leave in the order they arrived.
The message is errored when any of its units is. A message cut short by a
truncated frame is stored like any other, with the errored mark set, and the
words that did not arrive read as 0.

Reading
^^^^^^^

Software reads the head message one word at a time through
``PLOAM_RX_DATA``\ k, whose layout the register map gives, and removes it
with ``PLOAM_RX_POP``. A read while the FIFO is empty returns 0. A pop when
the FIFO is empty is ignored. It is ignored even when a message becomes
visible in the same cycle, and that message stays. A pop and a message's
last unit in the same cycle leave the count unchanged. A read in the same
cycle as a pop reads the head before the pop.

.. list-table:: PLOAM receive events, one pulse per message
   :header-rows: 1

   * - Event
     - Raised when
   * - ``received``
     - a message is stored
   * - ``errored``
     - a message is stored with its errored mark set
   * - ``dropped_full``
     - an addressed message is dropped because the FIFO was full

XGEM receive
~~~~~~~~~~~~

``hbl_xgem_rx`` finds the XGEM frames in the payload of every XGTC frame that
the frame parser passes on, keeps those whose XGEM Port-ID is enabled in the
Port-ID table, and passes their payload to XGEM decryption, which delivers it
on the XGEM stream master. Frames of other ports and idle frames are counted
and dropped. The block is on the line clock, takes a payload beat every cycle
and has no backpressure.

The block takes the payload beats of the frame parser as described under
Payload. A payload of the full frame ends on the beat holding XGTC word
``payload_end_word`` - 1, and a payload cut by loss of sync ends early with
``truncated``. The
frame's SFC, which goes into TUSER, is known before the first beat of its
payload. Word positions are 4-byte word numbers in the XGTC frame, HLend
being word 0, and the payload starts at ``start_word``.

Delineation
^^^^^^^^^^^

The payload is a chain of XGEM frames. Each starts with an 8-byte header,
whose fields are sent most significant first:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - PLI
     - 14
     - payload length in bytes, 0 to 16,383
   * - Key index
     - 2
     - key of the payload's encryption (see XGEM decryption), passed on
   * - XGEM Port-ID
     - 16
     - port; 0xFFFF marks an idle XGEM frame
   * - Options
     - 18
     - passed on
   * - LF
     - 1
     - last fragment of an SDU
   * - HEC
     - 13
     - BCH(63,51) check bits of the 51 bits above, then an even parity bit
       over all 64 bits

The payload follows the header and is padded to a multiple of A bytes. The
padding bytes are not checked. The first header is at ``start_word``, and
each next header at the header's word + 2 + (A/4) ceil(PLI / A).
Delineation goes on while at least 8 bytes remain before word
``payload_end_word`` (33,858 in XG-PON, 33,857 in XGS-PON). In XG-PON a
remainder of 4 bytes is skipped. In XGS-PON the payload is a whole number of
8-byte units and leaves no remainder, and the FS trailer after it is neither
delineated nor delivered.

The HEC decode corrects up to two bit errors anywhere in the header and
detects three. A header is judged by the first of these rules that applies:

.. list-table::
   :header-rows: 1

   * - Header
     - Outcome
     - Event
   * - either word from an uncorrectable codeword (``pay_errored``)
     - delineation lost for the rest of the XGTC frame
     - ``loss_errored``
   * - HEC uncorrectable
     - delineation lost for the rest of the XGTC frame
     - ``loss_hec``
   * - frame end (header word + 2 + (A/4) ceil(PLI / A)) past word
       ``payload_end_word``
     - delineation lost for the rest of the XGTC frame
     - ``loss_pli``
   * - Port-ID 0xFFFF
     - idle XGEM frame, dropped
     - ``frame_idle``
   * - Port-ID equal to a valid table entry
     - delivered through XGEM decryption
     - ``frame_delivered`` on its last beat at the port, unless decryption
       drops the frame
   * - any other Port-ID
     - dropped
     - ``frame_other_port``

A header from an uncorrectable codeword loses delineation even when its HEC
decodes, because such a header can decode with a wrong PLI and lead the
delineation into clean payload. ``hdr_corrected`` is raised for every header
judged by the second and later rules above whose HEC corrected at least one
bit, including one that then loses delineation on its PLI. Headers after a
loss are not judged and raise no event. Delineation restarts at the first beat
of the next XGTC frame.

An idle XGEM frame (ITU-T G.987.3, clause 9, XGEM framing) is recognized by
its Port-ID alone. Its PLI is followed as for any other frame, and a table
entry holding 0xFFFF never matches.

Port-ID table
^^^^^^^^^^^^^

A header matches when an entry with ``valid`` set holds its Port-ID. Several
matching entries deliver the frame once, with OMCI set when any of them has
it and with the bitwise OR of their key types as its key type. The lookup
uses the table as it stands 6 cycles after the beat holding the header's
second word is presented, so a change made between XGTC frames applies to the
whole of the next one.

XGEM stream
^^^^^^^^^^^

A delivered XGEM frame is one packet holding its PLI payload bytes, padding
dropped. Byte k of the payload is in beat k div (W/8), in bits W-1-8j down to
W-8-8j with j = k mod (W/8), and its ``m_xgem_tkeep`` bit is W/8-1-j. Every beat
but the last keeps all its bytes. The last beat keeps its first
((PLI - 1) mod (W/8)) + 1 bytes, and bytes not kept are zero. A delivered
frame with PLI 0 is one beat with ``m_xgem_tkeep`` 0, ``m_xgem_tdata`` 0 and
``m_xgem_tlast``, so its TUSER, LF included, reaches the sink. The payload of
an encrypted frame is delivered in clear, as XGEM decryption describes.

.. list-table::
   :header-rows: 1

   * - TUSER bits
     - Field
     - Meaning
   * - 105:90
     - ``port_id``
     - XGEM Port-ID
   * - 89:88
     - ``key_index``
     - key index
   * - 87:70
     - ``options``
     - options field
   * - 69
     - ``lf``
     - last fragment
   * - 68
     - ``omci``
     - the matching table entry is the OMCI port
   * - 67
     - ``errored``
     - a payload byte so far came from an uncorrectable codeword, or the
       frame was cut by truncation
   * - 66:16
     - ``sfc``
     - superframe counter of the XGTC frame
   * - 15:0
     - ``hdr_word``
     - word position of the XGEM header in the XGTC frame

Every TUSER field but ``errored`` is the same on all beats of a packet.
``errored`` is set from the beat that carries the first byte from an
uncorrectable codeword (``pay_errored``) to the end of the packet, so the last
beat tells whether the frame is errored. The header does not
set it. ``hdr_word`` increases from packet to packet within an XGTC frame.

A payload word leaves 22 cycles after the beat that brought it in, 12 of
them in XGEM decryption. At W = 64 a frame whose payload starts in the second
lane is realigned, so a word can wait one beat for the word that completes
its output beat. A frame
that ends then can give two beats at once, and the second waits in a 4-beat
output queue, which the header of the next frame drains.

Truncation
^^^^^^^^^^

When the payload ends with ``truncated`` while a delivered XGEM frame is open
(its header judged, not all of its payload words received), the packet ends on
the beats made from that last payload beat. The payload words received are
delivered with all 4 bytes of each kept, and the last beat has
``m_xgem_tlast`` and ``errored``. When no word is left to carry, the last beat
has ``m_xgem_tkeep`` 0. A header cut by truncation is not judged. A frame
whose PLI bytes have all arrived ends normally, also when the payload is
truncated inside its padding.

Events
^^^^^^

.. list-table::
   :header-rows: 1

   * - Event
     - Raised for
   * - ``frame_delivered``
     - the last beat of every packet at the port, raised by XGEM decryption
   * - ``frame_errored``
     - the last beat of a packet at the port with ``errored``, raised by
       XGEM decryption
   * - ``frame_idle``
     - an idle XGEM frame
   * - ``frame_other_port``
     - a frame whose Port-ID matches no valid entry
   * - ``hdr_corrected``
     - a judged header whose HEC corrected one or two bits
   * - ``loss_hec``
     - delineation lost on an uncorrectable header
   * - ``loss_errored``
     - delineation lost on a header from an uncorrectable codeword
   * - ``loss_pli``
     - delineation lost on a PLI past the payload

``frame_delivered`` and ``frame_errored`` are raised where a packet leaves
the port, so a frame that decryption drops raises neither of them. The
other events are raised by the receiver.

Errors
^^^^^^

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - header with one or two bit errors
     - corrected, ``hdr_corrected``, frame handled as usual
   * - header uncorrectable
     - rest of the XGTC frame dropped, ``loss_hec``
   * - header with a word from an uncorrectable codeword
     - rest of the XGTC frame dropped, ``loss_errored``
   * - PLI past the payload
     - rest of the XGTC frame dropped, ``loss_pli``
   * - payload byte from an uncorrectable codeword
     - frame delivered with ``errored``, ``frame_errored``
   * - payload truncated inside a delivered frame
     - packet ends with ``m_xgem_tlast`` and ``errored``, ``frame_errored``
   * - remainder of 4 bytes at the payload end (XG-PON)
     - skipped, no event
   * - idle XGEM frame, or Port-ID not enabled
     - dropped, ``frame_idle`` or ``frame_other_port``

XGEM decryption
~~~~~~~~~~~~~~~

``hbl_xgem_decrypt`` sits between XGEM receive and the XGEM stream port. It
decrypts the payload of every XGEM frame sent with key index 1 or 2, passes
frames with key index 0 unchanged and drops the frames it cannot decrypt.
The packets keep the form given under XGEM stream, with the same TKEEP,
TLAST and TUSER, the key index included, and the payload of an encrypted
frame leaves in clear. The stage is on the line clock, takes a beat in every
cycle and adds no backpressure, FIFO or gap.

The cipher is AES-128 (FIPS PUB 197, Advanced Encryption Standard) in counter
mode, as ITU-T G.987.3, 10-Gigabit-capable passive optical networks (XG-PON):
Transmission convergence (TC) layer specification, clause 15, gives it, and
for XGS-PON ITU-T G.9807.1, 10-Gigabit-capable symmetric passive optical
network (XGS-PON), Annex C, clause C.15.4. The key selection, the counter
blocks and the byte order below are this block's reading of those clauses,
and the model, the RTL and the independent check all follow it.

Keys
^^^^

Four key slots each hold a 128-bit key and a valid bit. Software loads them
through ``KEY_DATA``\ k and ``KEY_COMMIT`` (see Framing sublayer registers).

.. list-table::
   :header-rows: 1

   * - Slot
     - Key
   * - 0
     - unicast key 1
   * - 1
     - unicast key 2
   * - 2
     - broadcast key 1
   * - 3
     - broadcast key 2

The key index of the XGEM header selects the key. Key index 0 marks a frame
sent in clear, 1 and 2 select the first and second key of the port's key type,
and 3 is reserved. The key type is the ``key_type`` field of the port's
Port-ID entry (bits 18:17), with 0 for none, 1 for unicast, 2 for broadcast
and 3 reserved, which acts as none. When several valid entries hold the
frame's Port-ID, its key type is the bitwise OR of their key types, as its
OMCI flag is the OR of theirs. A unicast and a broadcast entry for one Port-ID
therefore give 3, and the port's encrypted frames are dropped. The key type is
read in the same lookup as the rest of the entry (see Port-ID table).

Counter blocks
^^^^^^^^^^^^^^

Payload byte p of a frame, counted from 0 after the header and without the
padding, is XORed with byte p mod 16 of keystream block p div 16. Keystream
block j is the AES-128 encryption of counter block j under the frame's key.
Byte 0 of a 128-bit key, counter block or keystream block is its most
significant byte (bits 127:120), as FIPS PUB 197 orders them.

Counter block 0 is a 64-bit string S followed by S again. S is bits 49 to 0
of the frame's SFC (bit 50 is left out) followed by the 14-bit intra-frame
counter IFC. IFC is the number of the 16-byte block of the XGTC frame that
holds the XGEM header, which is ``hdr_word`` div 4 (bits 15:2 of
``hdr_word``), 0 to 8,464.

Counter block j is counter block 0 plus j modulo 2^128, the block taken as
one 128-bit number. A frame never passes word ``payload_end_word``, so
IFC + j stays below 2^14 and the addition changes only the IFC field of the
second copy of S. This increment is the block's reading and was not
confirmed from the recommendation's text. The other reading adds j to S
before S is repeated, so that both copies change.

Frame handling
^^^^^^^^^^^^^^

The stage judges a frame at its first beat, by the first of these rules that
applies:

.. list-table::
   :header-rows: 1

   * - Rule
     - Frame
     - Outcome
     - Events
   * - 1
     - key index 0
     - delivered unchanged, whatever the key type
     - ``frame_delivered``, and ``frame_errored`` when errored
   * - 2
     - key index 3
     - dropped
     - ``drop_key_reserved``
   * - 3
     - key type none or reserved
     - dropped
     - ``drop_key_type``
   * - 4
     - the slot of its key type and key index not valid
     - dropped
     - ``drop_key_invalid``
   * - 5
     - any other
     - decrypted with the key of that slot
     - ``frame_decrypted``\ s for slot s, ``frame_delivered``, and
       ``frame_errored`` when errored

A dropped frame is dropped whole, and none of its beats leaves the port. A
decrypted frame keeps the key it took at its first beat up to its last beat.

One counter block is started at each beat of a decrypted frame that begins a
16-byte block of the payload and keeps at least one byte. These are beats 0,
4, 8 and so on at W = 32 and beats 0, 2, 4 and so on at W = 64. Only the bytes
that TKEEP keeps are XORed, and bytes that it does not keep stay zero. A beat
that keeps no byte, such as the one beat of a PLI-0 frame or the TKEEP-0
last beat of a truncated frame, starts no block and leaves with data 0.

Errored and truncated frames are decrypted like any other and keep their
TLAST and ``errored``. A truncated frame delivers its payload bytes from the
first on, as far as they arrived, and each is XORed with the keystream byte
of its own position.

Every beat that leaves, decrypted or passed in clear, takes exactly 12
cycles (``XGEM_DECRYPT_LATENCY``) from the stage's input to the port. The
latency given under XGEM stream includes them.

Key changes
^^^^^^^^^^^

A frame reads the slots in the cycle in which its first beat enters the
stage, 12 cycles before that beat leaves the port. A commit is applied in
one line cycle c of its APB access, and the slot holds the new contents from
the clock edge that ends cycle c. A frame whose first beat enters in cycle
c + 1 or later takes the new contents. A frame whose first beat enters in
cycle c itself takes the old contents, so a first beat and a commit in one
cycle see the slot as it was before the commit. A frame that has started
keeps its key when its slot is changed or cleared before its last beat.

Events
^^^^^^

.. list-table::
   :header-rows: 1

   * - Event
     - Counter
     - Raised for
   * - ``frame_delivered``
     - ``XGEM_DELIVERED``
     - the last beat of every packet at the port
   * - ``frame_errored``
     - ``XGEM_ERRORED``
     - the last beat of a packet at the port with ``errored``
   * - ``frame_decrypted``\ s, s = 0 to 3
     - ``XGEM_DECRYPTED``\ s
     - the last beat of a packet at the port decrypted with slot s
   * - ``drop_key_reserved``
     - ``XGEM_DROP_KEY_RESERVED``
     - a frame dropped for key index 3
   * - ``drop_key_invalid``
     - ``XGEM_DROP_KEY_INVALID``
     - a frame dropped because its slot is not valid
   * - ``drop_key_type``
     - ``XGEM_DROP_KEY_TYPE``
     - a frame dropped because its key type is none or reserved

A drop event is raised in the cycle in which the frame's last beat would
have left the port. A dropped frame raises no ``frame_delivered`` or
``frame_errored``, so ``XGEM_DELIVERED`` and ``XGEM_ERRORED`` count the
packets that the port carried. Each drop event also raises XGEM_KEY_DROP
(interrupt bit 18).

Resets
^^^^^^

A line reset empties the stage, and none of the beats in it leaves the port.
It clears the four slots to key 0 and valid 0, and the staged key to 0. An
APB reset alone leaves the stage, the slots and the staged key as they are,
and the traffic goes on.

Bandwidth map
~~~~~~~~~~~~~

The bandwidth map unit (``hbl_xgtc_bwmap``) takes the allocation structures
of every accepted frame from the frame parser, at up to one structure a
cycle. It decodes each structure's HEC, looks its Alloc-ID up in the Alloc-ID
table and groups this ONU's allocations into bursts. Each burst becomes one
grant descriptor for the PHY, and its allocation list enters the allocation
queue that the upstream framer reads. Descriptors and lists leave in the
same order, the order of the bursts in the bandwidth maps. The PHY takes a
descriptor whenever its grant queue has room.

Structures and the table
^^^^^^^^^^^^^^^^^^^^^^^^

A structure is accepted when its HEC decodes, with up to two bit errors
corrected, and none of its bytes came from an uncorrectable codeword
(``errored``). A structure with three bit errors is always detected. A
structure with a byte from an uncorrectable codeword is dropped even when
its HEC decodes, because a miscorrected HEC can pass. Every dropped structure
raises ``alloc_fail``. An accepted structure that was not a codeword as
received, in any of its 64 bits, raises ``alloc_corrected``.

An accepted structure matches the valid table entry with its Alloc-ID, and
the lowest such index when several hold it. The index is the T-CONT index of
the allocation. The table is read when the structure reaches the lookup, as
described under Tables, and the entry's ``random_delay`` flag is read in the
same cycle. A match raises ``alloc_matched``, and a match with the FWI bit
set also raises ``fwi``. Structures that match no entry belong to other ONUs
and are ignored.

Bursts
^^^^^^

The structures of a map are taken in order:

- A matched structure with StartTime other than 0xFFFF opens a burst.
- A matched structure with StartTime 0xFFFF joins the open burst when the
  structure just before it in the map opened or joined that burst.
  Otherwise it is an orphan. It is dropped and raises ``chain_orphan``.
- Any other structure, dropped or not matched, closes the open burst.
- The end of the map (the structure numbered ``bwmap_len``) closes the open
  burst. A map cut short by truncation ends with an errored unit, which
  closes it. A map cut exactly between two structures leaves its burst open
  until the next frame record closes it.

A burst's first allocation gives its StartTime, burst profile, PLOAMu flag
and Alloc-ID entry. Every allocation of the burst, the first included, is
one entry of its list in map order.

Grant descriptor
^^^^^^^^^^^^^^^^

A closed burst that is not dropped gives one descriptor. P is the PLOAMu
flag of its first allocation, the sum runs over the GrantSize of every
allocation of the burst, and U is the unit of the PON mode (1 or 4 upstream
words).

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``tag``
     - count of descriptors taken since the line reset, modulo 256
   * - ``sfc_low``
     - SFC bits 7 to 0 of the frame whose map opened the burst
   * - ``start``
     - min(65,535, U x StartTime + d), where d is the delay of the
       serial-number pair in force when the first allocation's entry has
       ``random_delay`` set, and 0 otherwise
   * - ``length``
     - min(65,535, 2 + 12 P + U x sum of GrantSize)
   * - ``profile``
     - burst profile, zero-extended
   * - ``fec_on``
     - bit ``profile`` of ``FEC_CTRL.fec_on``
   * - ``seed``
     - the frame's 51-bit SFC followed by bits 6 to 0 of StartTime as
       received in the map
   * - ``start_ref``
     - 1, so that ``start`` places the first word of the XGTC burst and the
       PSBu goes out before it

The length counts the XGTC header word, the PLOAMu (12 words) when the first
allocation asks for it, the U x GrantSize words of every allocation, which
hold its DBRu and XGEM frames, and the trailer word. Both sums are formed at
full width. A start or length above 65,535 gives 65,535, which is above the
upstream frame length, so the PHY rejects the grant as BAD_FRAME. The seed
keeps the received StartTime because the OLT does not know the delay.
``FEC_CTRL`` is read in the cycle the burst closes, so a change takes effect
for bursts closed after it.

The limits of the map in G.9807.1 clause C.8.1.1.3 (StartTime at most 9,719,
and StartTime plus the GrantSizes of a series at most 14,580 units) bind the
OLT, and the bandwidth map does not check them. Within them ``start`` is at
most 38,876 + d in XGS-PON. The PHY rejects a burst whose ``length`` is
above F as BAD_FRAME, so a series longer than one upstream frame, which the
limits allow, is never sent.

Serial-number pair
^^^^^^^^^^^^^^^^^^

A serial-number response is a burst whose first allocation's Alloc-ID entry
has ``random_delay`` set. It goes out after a delay that software chooses and
carries the Serial_Number_ONU message that software composed for that delay.
The block keeps the message and the delay together as a pair, so that a
response always sends the message written for the delay it took.

Two banks each hold a default PLOAM message and a delay, and one of them is
in force. Software stages the message in ``PLOAM_TX_DATA`` and the delay in
``SN_DELAY``, then commits both with ``PLOAM_TX_CTRL.default``. In one line
cycle they are copied into the bank not in force, which then becomes the
bank in force. ``SN_PAIR`` reads the bank in force and its delay.

A burst that closes and is accepted, with its descriptor queued, takes the
bank in force in its closing cycle:

- When its first allocation's entry has ``random_delay`` set, the bank's
  delay is added to its ``start``, as given under Grant descriptor,
  ``SN_PAIRS_USED`` counts it and SN_PAIR_USED is raised.
- When its first allocation has the PLOAMu flag, its allocation list records
  the bank (the ``pair`` field of its entries), whose default message its
  PLOAMu uses as the PLOAMu section states, and holds a reference on it. The
  reference is released when the last word of the burst's PLOAMu is taken
  into its packet, or when its list is dropped because the PHY rejected or
  flushed the grant. A dropped list's release waits one cycle when a
  finished PLOAMu releases its bank in the same cycle, so ``SN_PAIR.busy``
  can read 1 for one line cycle longer.

``SN_PAIR.busy`` is set while the bank not in force holds a reference. A
commit while it is set is refused, so nothing changes, and PLOAM_TX_REFUSED
is raised. A commit therefore never changes the message of a burst that has
taken its bank and not yet sent its PLOAMu. When a commit and a burst close
fall in the same cycle, the burst takes the bank in force before the commit.
A pair that is not refreshed is used again by every later serial-number
response.

The delay counts upstream words and is added as it stands, never clamped to
the room left in the upstream frame. With ``start_ref`` at 1 the PHY accepts
a ``start`` below F + ``max_random_delay_words`` (3,733 words in XG-PON and
14,930 in XGS-PON, 48 µs) and times a start at or past F from the same
upstream frame, as its Grant checks and issue section states. A larger delay
can take ``start`` past that limit, and the PHY then rejects the grant as
BAD_FRAME.

The Serial_Number_ONU message (G.987.3 clause 11.3, G.9807.1 clause C.11)
reports the delay in its Random_delay field, which software fills in the
message it stages. The block neither reads nor writes that field. Taking the
field as a count of bit periods at 2.48832 Gbit/s in both modes, it holds
32 x ``SN_DELAY.delay`` in XG-PON and 8 x ``SN_DELAY.delay`` in XGS-PON.
That unit is a reading to confirm. It comes from a public description of the
message, not from the recommendation's text.

A line reset sets the messages and delays of both banks to 0, puts bank 0 in
force, drops every reference and sets ``SN_DELAY`` to 0. An APB reset changes
none of them.

Allocation queue and descriptor FIFO
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The allocation queue holds ``max_allocs`` x (``max_eqd_frames`` + 2)
allocations in a RAM. Its entries are ``hbl_xgtc_alloc_t`` records:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``tcont``
     - T-CONT index (the matching table index)
   * - ``dbru``
     - DBRu flag of the allocation
   * - ``ploamu``
     - PLOAMu flag of the allocation
   * - ``pair``
     - bank of the serial-number pair that the burst took, used when its
       first allocation has the PLOAMu flag
   * - ``grant_size``
     - GrantSize
   * - ``last``
     - 1 on the burst's last allocation only

The allocations of an open burst are written as they arrive but are seen
by the upstream framer only when the burst closes and is accepted, all at
once. A list is therefore never split, and it is in the queue before its
descriptor is offered to the PHY. The framer can take one allocation from
the head in every cycle. A place in the queue is freed when the framer takes
its allocation, and the allocations of an open burst take places while they
wait.

The descriptor FIFO holds ``max_grants`` descriptors. A descriptor takes its
place when its burst closes and frees it when the PHY takes it. A descriptor
offered to the PHY stays unchanged until it is taken.

Drops
^^^^^

A burst is dropped whole, leaving no descriptor and no allocation, and it
takes no serial-number pair. The checks are made when the burst closes, in this
order:

.. list-table::
   :header-rows: 1

   * - Condition
     - Event
   * - one of its allocations arrived while the queue held ``max_allocs`` x
       (``max_eqd_frames`` + 2) allocations
     - ``allocs_dropped`` (``ALLOCS_DROPPED``)
   * - the descriptor FIFO holds ``max_grants`` descriptors, counting those
       of closed bursts not yet taken by the PHY
     - ``burst_dropped`` (``BURSTS_DROPPED``)

Events
^^^^^^

.. list-table::
   :header-rows: 1

   * - Event
     - Counter
     - Raised for
   * - ``alloc_corrected``
     - ``ALLOC_CORRECTED``
     - an accepted structure that was corrected
   * - ``alloc_fail``
     - ``ALLOC_FAILS``
     - a structure dropped as uncorrectable or errored
   * - ``alloc_matched``
     - ``ALLOC_MATCHED``
     - an accepted structure that matched a valid entry, orphans included
   * - ``chain_orphan``
     - ``CHAIN_ORPHANS``
     - a matched chained structure with no burst to join
   * - ``fwi``
     - ``FWI``
     - a matched structure with the FWI bit set
   * - ``burst_dropped``
     - ``BURSTS_DROPPED``
     - a burst dropped because the descriptor FIFO was full
   * - ``allocs_dropped``
     - ``ALLOCS_DROPPED``
     - a burst dropped because the allocation queue was full
   * - ``sn_pair_used``
     - ``SN_PAIRS_USED``
     - an accepted burst whose first allocation's entry has ``random_delay``
       set, which took the delay of the pair in force

Line reset
^^^^^^^^^^

A line reset empties the allocation queue and the descriptor FIFO, closes
the open burst without a descriptor and sets the tag count to 0. Descriptors not yet taken by the PHY and allocations not yet
taken by the framer are lost.

Upstream framer
~~~~~~~~~~~~~~~

The upstream framer builds the payload packet of every burst that the PHY
issues. It pairs the PHY's verdicts, which come in grant order, with the
allocation lists that the bandwidth map queued for the same grants. The list
of a rejected grant is dropped. For an issued grant the framer asks the SDU
source for the data of each allocation and builds the packet: the upstream
XGTC header, the PLOAMu when the burst's first allocation asks for one, then
per allocation the DBRu and the XGEM frames, and the BIP-32 trailer. The
packet leaves on the PHY's payload stream, delimited by TLAST, and is always
exactly the grant descriptor's length of 1 + 12 (with PLOAMu) + U x the sum
of GrantSize + 1 words. Byte and bit order are those of the line format. Every
field of the packet is a whole number of 4-byte words.

Packet layout
^^^^^^^^^^^^^

.. list-table:: Packet of an issued grant, in order
   :header-rows: 1

   * - Part
     - Words
     - Content
   * - header
     - 1
     - ONU-ID 10, Ind 9, HEC 13
   * - PLOAMu
     - 12 or 0
     - present when the first allocation of the burst has the PLOAMu flag
   * - DBRu
     - 1 or 0
     - per allocation with the DBRu flag and a GrantSize of at least 1:
       BufOcc 24, CRC-8 8
   * - XGEM frames
     - rest of U x GrantSize
     - per allocation: the source's fragments, then idle frames up to the
       budget, then zeros
   * - trailer
     - 1
     - BIP-32, the XOR of every earlier word of the packet

The header's ONU-ID is the assigned ONU-ID, or 0x3FF while none is assigned.
Ind bit 8 (PLOAM queue status) is 1 when the PLOAM transmit FIFO holds a
message beyond the one that this burst sends. Bits 7 to 1 are
``IND.reserved``, and bit 0 is ``IND.dying_gasp`` ORed with the
``dying_gasp`` input. The HEC is the HLend's code, the BCH(63,51) code with
parity shortened to 32 bits.

The DBRu carries the occupancy that the source gave in its answer, in 4-byte
words, sent as given. The CRC-8 is the remainder of the 24 BufOcc bits,
followed by eight zero bits, divided by x^8 + x^2 + x + 1, with no preset and
no final inversion.

An allocation of GrantSize G takes 4 U G bytes. Its DBRu, when it has one,
takes 4 of them, and the other X bytes carry XGEM frames. The allocation's
budget is X rounded down to a multiple of A, which is
4 G - 4 with a DBRu and 4 G without one in XG-PON, and 16 G - 8 and 16 G in
XGS-PON. Each XGEM frame is its 8-byte header (PLI, key index 0, Port-ID,
options 0, LF, HEC), its PLI payload bytes and padding bytes of 0x55 up to a
multiple of A. A fragment's Port-ID, length (the PLI) and LF (the SDU-end
bit) come from its descriptor.

After the source's fragments the framer fills the budget with idle frames
(Port-ID 0xFFFF, LF 1, payload bytes 0x00) of PLI at most 16,383 rounded
down to a multiple of A, which is 16,380 in XG-PON and 16,376 in XGS-PON.
When exactly 8 bytes are left, one idle frame of PLI 0 fills them. In
XG-PON a remainder of 4 bytes, which can hold no header, is sent as zeros.
The bytes of X beyond the budget, 4 bytes in XGS-PON with a DBRu and none
otherwise, are sent as zeros at the end of the allocation.

SDU source interface
^^^^^^^^^^^^^^^^^^^^

The framer sends the source one request for each allocation of each issued
grant, in grant and allocation order, and never for a rejected grant. A
request carries the allocation's T-CONT index and its XGEM byte budget, as
given under Packet layout. Requests go out as the verdicts arrive, up to 8
allocations ahead of the one being built and at most one every two cycles, so
the source's latency is paid once for every 8 allocations.

.. list-table:: SDU source ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``sdu_req_valid``, ``sdu_req_ready``
     - out, in
     - 1, 1
     - request handshake; a request is held until taken
   * - ``sdu_req``
     - out
     - struct
     - ``tcont`` (T-CONT index) and ``budget`` (bytes)
   * - ``s_sdu_tvalid``, ``s_sdu_tready``
     - in, out
     - 1, 1
     - answer stream handshake
   * - ``s_sdu_tdata``
     - in
     - 2W
     - fragment bytes, first byte in bits 2W-1 to 2W-8
   * - ``s_sdu_tkeep``
     - in
     - 2W/8
     - one bit for each byte, bit 2W/8-1 for the first
   * - ``s_sdu_tlast``
     - in
     - 1
     - last beat of an allocation's answer
   * - ``s_sdu_tuser``
     - in
     - struct
     - ``occupancy`` and ``occ`` on the first beat of an answer,
       ``frag_start`` and ``frag`` (Port-ID, length, SDU end) on the first
       beat of a fragment

The source answers the requests in order, and offers a beat only for a request
it has taken. ``s_sdu_tready`` can be high while no answer is due. Each answer
is one occupancy beat, whose data and TKEEP are ignored, then zero or more
fragments, and TLAST on its final beat. A fragment starts on a new beat and
takes max(1, ceil(length / (2W/8))) beats. Its bytes are placed from the first
byte of each beat, and TKEEP marks them. A byte outside TKEEP is sent as zero.

The fragments of an answer must fit the budget: the sum, over its fragments,
of 8 plus the length rounded up to a multiple of A is at most the budget. A
fragment that breaks the budget is cut. When at least 8 bytes of the budget
are left, the framer sends its header with PLI equal to the bytes left minus
8 and LF 0, and the bytes that fit. The bytes left are a multiple of A, so
the cut frame has no padding. The rest of the answer is taken and
dropped, and the cut raises ``budget_cut``. A fragment whose answer ends
before its length is complete is completed with zero bytes, and beats beyond
a fragment's length are dropped. No byte of a dropped fragment is sent.

Let S be the source latency, the number of cycles from the edge at which a
request is taken to the edge at which the first beat of its answer is offered,
with every later beat of the answer offered without a gap. The source must
meet S <= 40, and the figures below are stated for that limit. A source with a
longer latency, or with gaps, needs a larger ``ISSUE_LEAD`` by the rule at the
end of this section. The framer adds 3 cycles from the PHY's ISSUED verdict to
the first request of the grant, with ``sdu_req_ready`` high, and at most 5
cycles from the edge at which a beat is taken to the edge at which the payload
beat that completes with its words is offered. The testbench measured 3 and 4
cycles at W = 32, and 3 and 5 at W = 64, as the shortest over its packets.
Each allocation also spends one cycle on its occupancy beat and one on
closing, and the request of an allocation waits until the allocation 8 places
ahead of it has been built. The framer's words therefore reach the PHY at most
D = 8 + 2A + S x ceil(A / 8) cycles after the verdict, where A counts the
allocations of the burst and of every earlier burst whose packet is still
being built at its verdict. The first payload beat of the packet is therefore
offered within D cycles of the verdict as well. Without a PLOAMu it waits for
the first allocation's occupancy, because the header word alone does not fill
a beat.

After that, the framer takes one source beat and offers one payload beat of
2W/32 words in each cycle that its input and output allow. A fragment's
first beat gives its 2-word header as well. At the smallest SDU, one byte, a
12-byte XGEM frame comes from each source beat, which is 8 bytes per cycle at
W = 32 (limited by the payload stream) and 12 bytes per cycle at W = 64.
Both are above the upstream line rate, 4 and 8 bytes per cycle in XGS-PON.
Over an allocation of 3,000 words of 1- to 8-byte SDUs, with neither the
source nor the PHY stalling, the testbench measured 2.00 words per cycle at
W = 32 in both modes, and at W = 64 3.99 in XGS-PON and 3.47 to 3.48 in
XG-PON.

The PHY never underruns a packet that is ready at its ISSUED verdict and is
then delivered at the rate that the payload stream section states. The
framer's packet comes up to D cycles later, and each gap in the source's
answers adds one cycle to D. A source that answers every request within S
cycles therefore never causes an UNDERRUN when ``ISSUE_LEAD`` is at least
4,096 + D x b upstream bits, where b is the number of upstream bits per line
cycle (8 and 16 for XG-PON at W = 32 and 64, 32 and 64 for XGS-PON). With S =
40 and a burst of one allocation, this is 5,696 bits in XGS-PON at W = 32 and
7,296 bits at W = 64, so the reset value of 8,192 is enough. A burst of 64
allocations at S = 40 needs 18,688 and 33,280 bits when no earlier packet is
being built.

Line reset and flush
^^^^^^^^^^^^^^^^^^^^

A line reset clears the verdicts, the allocation lists, the requests and the
answers in flight. A request offered and not yet taken is withdrawn, and the
answer beats that the framer has taken and not yet built into a packet are
lost. While the line domain is in reset, and for at least one cycle after
its release, ``sdu_req_valid`` and ``s_sdu_tready`` are 0. The source must drop
every request it has taken and every answer beat it has not delivered when
the line domain enters reset, and take the first request after it as a new
start. Its own reset may be the line reset of ``hbl_onu``. The PLOAM transmit
FIFO is emptied. An APB reset does not touch the requests, the answers or
the packets.

A flush of the PHY does not reach the source. A grant flushed before its
verdict gets the FLUSHED verdict, its list is dropped and no request is made
for it. The packet of a grant issued before the flush is built in full and
consumed by the PHY, which answers ABANDONED, so every request in flight is
answered and its bytes are lost.

PLOAMu
^^^^^^

Software stages a message in ``PLOAM_TX_DATA`` and commits it whole with
``PLOAM_TX_CTRL.send``. The transmit FIFO holds ``ploam_tx_depth`` messages.
When a packet's header is built for a burst whose first allocation has the
PLOAMu flag, the FIFO's head message is chosen. While the FIFO is empty, the
default message of the bank that the burst took when it closed is chosen
instead (see Serial-number pair). The choice holds for the whole message, so
a message committed meanwhile waits for the next PLOAMu. A message from the
FIFO is removed when its last word enters the packet. It is sent once,
whatever the burst's outcome. A rejected grant takes no message, so its
PLOAMu stays queued. ``PLOAM_TX_STATUS.count`` reads the messages waiting.

Events
^^^^^^

.. list-table::
   :header-rows: 1

   * - Event
     - Counter
     - Raised when
   * - ``list_dropped``
     - ``GRANTS_REJECTED``
     - the allocation list of a rejected or flushed grant has been dropped
   * - ``packet_built``
     - ``PACKETS_BUILT``
     - the last beat of a packet is taken by the PHY
   * - ``burst_sent``, ``burst_underrun``, ``burst_abandoned``
     - ``BURSTS_SENT``, ``BURSTS_UNDERRUN``, ``BURSTS_ABANDONED``
     - the PHY gives that outcome for a burst
   * - ``length_mismatch``
     - ``LENGTH_MISMATCHES``
     - an outcome has ``length_mismatch`` set
   * - ``budget_cut``
     - ``BUDGET_CUTS``
     - a fragment breaks its allocation's budget
   * - ``ploam_sent``
     - ``PLOAM_SENT``
     - a message from the transmit FIFO is sent
   * - ``ploam_default_sent``
     - ``PLOAM_DEFAULT_SENT``
     - a default message is sent

A burst that ends UNDERRUN or ABANDONED also counts once in ``TCONT_LOST``\ a
for every T-CONT a that has an allocation in it, however many. Its packet has
been built by then, so the bytes that the source gave for it are lost. For
every allocation of T-CONT a in such a burst, ``TCONT_LOST_BYTES``\ a adds
the PLI of every XGEM frame other than an idle frame that the framer put into
that allocation. These are the SDU bytes the OLT would have received, without
headers or padding. A fragment cut at its budget counts the PLI written in its
header. A burst that ends SENT, and a grant rejected or flushed before its
verdict, adds nothing. The total is added a few cycles after the outcome,
one allocation every second cycle.

The framer keeps the byte total of every allocation it has built until its
burst's outcome. The totals that wait belong to bursts that have been built,
in full or in part, and have no outcome yet. These are issued grants waiting
for their outcome, and the PHY holds at most 32 of them (see Grant checks and
issue). A burst has at most Q = ``max_allocs`` x (``max_eqd_frames`` + 2)
allocations, because its whole list must fit in the allocation queue, and
neither the bandwidth map nor the PHY limits it further. An allocation of
GrantSize 0 adds no word to the packet, so the length limit does not bound
the count. Up to 32 Q totals can therefore wait in traffic that this
specification allows.

The framer holds Q totals (384 in the shipped builds), which is one list of
the largest size. A total frees its place when it is added to its counter, or
dropped for a burst that was sent, one total every second cycle after the
outcome. When Q totals wait, the next allocation waits to close until a place
is freed. The oldest burst that holds totals and has no outcome has then been
built in full, because any list fits, so its outcome and the wait end once the
PHY has finished that burst. A burst whose allocations wait this way is built
later by the same time, and it can underrun. No close waits while the totals
of earlier bursts and the allocations of the burst being built number at most
Q together.

Errors and mode changes
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - HLend uncorrectable, or in an uncorrectable codeword
     - The frame is dropped whole, so no allocation, PLOAM message or XGEM
       frame of it is used. HLEND_FAILS counts it and HLEND_FAIL is raised.
   * - allocation structure uncorrectable
     - That allocation is dropped and counted. A following chained (0xFFFF)
       allocation has no burst and is dropped too.
   * - XGEM header uncorrectable, or PLI past the end of the payload
     - The rest of the frame's payload is dropped and counted. Delineation
       restarts at the next frame.
   * - XGEM header with a byte from an uncorrectable codeword
     - Delineation is lost for the rest of the frame and counted, as for an
       uncorrectable header, even when the header's HEC decodes.
   * - other byte from an uncorrectable codeword
     - The XGEM frame or PLOAM message that holds it is delivered with
       ``errored`` set. An encrypted XGEM frame is decrypted all the same.
   * - XGEM frame with key index 3, of a port with key type none or
       reserved, or whose key slot is not valid
     - The frame is dropped whole and counted in its decryption counter,
       and XGEM_KEY_DROP is raised. It is not counted in XGEM_DELIVERED or
       XGEM_ERRORED.
   * - frame truncated by loss of sync
     - The open XGEM frame ends with TLAST and ``errored``. The frame's
       bursts are flushed by the PHY.
   * - PLOAM receive FIFO full
     - The new message is dropped, PLOAM_DROPPED counts it and
       PLOAM_RX_OVERFLOW is raised.
   * - grant rejected or flushed by the PHY
     - The allocation list is dropped in order, GRANTS_REJECTED counts it
       and GRANT_REJECTED is raised. No SDU byte is taken for it.
   * - StartTime within the PSBu length of the frame start
     - The burst's preamble starts before the upstream frame start, where
       the start reference places it.
   * - StartTime or a series past the limits of the map
     - Not checked. A descriptor whose ``start`` or ``length`` is past the
       PHY's limits is rejected as BAD_FRAME, and its list is dropped.
   * - pair commit while ``SN_PAIR.busy`` is set
     - Refused. The staged message, ``SN_DELAY`` and both banks are
       unchanged, and PLOAM_TX_REFUSED is raised.
   * - burst abandoned or underrun after its packet was fetched
     - Counted in BURSTS_UNDERRUN or BURSTS_ABANDONED, and in
       ``TCONT_LOST``\ a for each of its T-CONTs. The SDU bytes of each of
       its allocations are added to ``TCONT_LOST_BYTES``\ a of the
       allocation's T-CONT. BURST_UNDERRUN or BURST_ABANDONED is raised.
   * - line reset
     - The line logic of both blocks restarts. The allocation queue and open
       bursts are cleared, and the SDU requests and answers in flight are
       cancelled as Line reset and flush states.
   * - ONU-ID unassigned
     - Only broadcast PLOAM messages and the table entries that software
       enabled are used.

Framing sublayer registers
~~~~~~~~~~~~~~~~~~~~~~~~~~

The framing sublayer's registers follow the PHY's scheme. Its APB4 slave
answers ``ID``, ``BUILD`` and ``CDC_STATUS`` in the APB domain with no wait
state, and carries every other access to the line-domain register file
through its own request and acknowledge handshake. The rules of the PHY's
APB access section hold here unchanged: the strobes, PSLVERR for an address
not listed, the refusal of an access while the line domain is in reset or
enters reset, the 8-cycle window after the release, the 64-cycle time-out
with ``timeout`` and ``pending``, and an APB reset in mid-access. The offsets
below are within the framing sublayer's window, which ``hbl_onu`` places at
0x1000.

``ID`` reads the block identifier 0x4858 and the release number 1.2.1,
which the framing sublayer shares with ``hbl_onu``.
``BUILD`` reads the framing sublayer's fields of the configuration.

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
     - 0x48580121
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
     - ``ONU_ID``
     - RW
     - line
     - 0
   * - 0x104
     - ``IRQ_STATUS``
     - RO, W1C
     - line
     - 0
   * - 0x108
     - ``IRQ_ENABLE``
     - RW
     - line
     - 0
   * - 0x10C
     - ``SNAPSHOT``
     - WO
     - line
     - 0
   * - 0x110
     - ``FEC_CTRL``
     - RW
     - line
     - 0
   * - 0x114
     - ``SN_DELAY``
     - RW
     - line
     - 0
   * - 0x118
     - ``SN_PAIR``
     - RO
     - line
     - 0
   * - 0x11C
     - ``IND``
     - RW
     - line
     - 0
   * - 0x120 + 4k, k = 0 to 3
     - ``KEY_DATA``\ k
     - WO
     - line
     - 0
   * - 0x130
     - ``KEY_COMMIT``
     - WO
     - line
     - 0
   * - 0x134
     - ``KEY_STATUS``
     - RO
     - line
     - 0
   * - 0x140
     - ``PLOAM_RX_STATUS``
     - RO
     - line
     - 0
   * - 0x144
     - ``PLOAM_RX_POP``
     - WO
     - line
     - 0
   * - 0x148
     - ``PLOAM_TX_CTRL``
     - WO
     - line
     - 0
   * - 0x14C
     - ``PLOAM_TX_STATUS``
     - RO
     - line
     - 0
   * - 0x180 + 4k, k = 0 to 13
     - ``PLOAM_RX_DATA``\ k
     - RO
     - line
     - 0
   * - 0x200 + 4k, k = 0 to 11
     - ``PLOAM_TX_DATA``\ k
     - RW
     - line
     - 0
   * - 0x240 + 4k, k = 0 to 11
     - ``PLOAM_DEFAULT``\ k
     - RO
     - line
     - 0
   * - 0x300 to 0x378
     - counters
     - RO
     - line
     - 0
   * - 0x380 + 4a, a below ``alloc_ids``
     - ``TCONT_LOST``\ a
     - RO
     - line
     - 0
   * - 0x400 + 4a, a below ``alloc_ids``
     - ``ALLOC_ENTRY``\ a
     - RW
     - line
     - 0
   * - 0x480 + 4a, a below ``alloc_ids``
     - ``TCONT_LOST_BYTES``\ a
     - RO
     - line
     - 0
   * - 0x500 to 0x518
     - decryption counters
     - RO
     - line
     - 0
   * - 0x800 + 4p, p below ``xgem_ports``
     - ``PORT_ENTRY``\ p
     - RW
     - line
     - 0

Unused bits read 0 and are ignored on write. A write to a read-only
register is ignored without error, and a write-only register reads 0.

.. list-table:: Fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``ID``
     - 3:0
     - ``patch``
     - release patch number, 1
   * - ``ID``
     - 7:4
     - ``minor``
     - release minor number, 2
   * - ``ID``
     - 15:8
     - ``major``
     - release major number, 1
   * - ``ID``
     - 31:16
     - ``block``
     - block identifier, 0x4858
   * - ``BUILD``
     - 7:0
     - ``xgem_ports``
     - build value
   * - ``BUILD``
     - 15:8
     - ``max_allocs``
     - build value
   * - ``BUILD``
     - 21:16
     - ``alloc_ids``
     - build value
   * - ``BUILD``
     - 26:22
     - ``ploam_rx_depth``
     - build value
   * - ``BUILD``
     - 30:27
     - ``ploam_tx_depth``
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
   * - ``ONU_ID``
     - 9:0
     - ``onu_id``
     - the ONU-ID assigned to this ONU
   * - ``ONU_ID``
     - 31
     - ``valid``
     - the ONU-ID is assigned; while it is 0 only broadcast PLOAM messages
       are kept
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - 18:0
     - events
     - see the framing sublayer's event table
   * - ``SNAPSHOT``
     - 0
     - ``take``
     - write 1 to copy every counter; reads 0
   * - ``FEC_CTRL``
     - 3:0
     - ``fec_on``
     - bit b turns upstream FEC on for bursts of BWmap burst profile b
   * - ``SN_DELAY``
     - 15:0
     - ``delay``
     - staged delay of the next serial-number pair, in upstream words
       (4 bytes at the upstream line rate)
   * - ``SN_PAIR``
     - 15:0
     - ``delay``
     - delay of the pair in force
   * - ``SN_PAIR``
     - 16
     - ``bank``
     - bank in force
   * - ``SN_PAIR``
     - 31
     - ``busy``
     - the bank not in force is still referenced, so a commit would be
       refused
   * - ``IND``
     - 0
     - ``dying_gasp``
     - dying gasp bit of the Ind field, sent as the OR of this bit and the
       ``dying_gasp`` input
   * - ``IND``
     - 7:1
     - ``reserved``
     - reserved bits 7 to 1 of the Ind field, sent as written
   * - ``KEY_DATA``\ k
     - 31:0
     - ``key``
     - bytes 4k to 4k + 3 of the staged key, byte 4k in bits 31:24
   * - ``KEY_COMMIT``
     - 1:0
     - ``slot``
     - key slot to write
   * - ``KEY_COMMIT``
     - 31
     - ``valid``
     - valid bit written into the slot with the staged key, where 0 clears
       the slot
   * - ``KEY_STATUS``
     - 3:0
     - ``valid``
     - bit s is the valid bit of key slot s
   * - ``PLOAM_RX_STATUS``
     - 4:0
     - ``count``
     - whole messages held in the receive FIFO
   * - ``PLOAM_RX_POP``
     - 0
     - ``pop``
     - write 1 to remove the head message; ignored when the FIFO is empty
   * - ``PLOAM_RX_DATA``\ k, k = 0 to 11
     - 31:0
     - ``message``
     - bytes 4k to 4k + 3 of the head message, byte 4k in bits 31:24
   * - ``PLOAM_RX_DATA12``
     - 31
     - ``errored``
     - the head message is marked errored, as described under Frame parser
       and PLOAM receive
   * - ``PLOAM_RX_DATA12``
     - 18:0
     - ``sfc_hi``
     - bits 50 to 32 of the SFC of the frame that carried the head message
   * - ``PLOAM_RX_DATA13``
     - 31:0
     - ``sfc_lo``
     - bits 31 to 0 of that SFC
   * - ``PLOAM_TX_CTRL``
     - 0
     - ``send``
     - write 1 to append the staged message to the transmit FIFO
   * - ``PLOAM_TX_CTRL``
     - 1
     - ``default``
     - write 1 to commit the staged message and ``SN_DELAY.delay`` as the
       serial-number pair in force
   * - ``PLOAM_TX_STATUS``
     - 3:0
     - ``count``
     - messages waiting in the transmit FIFO
   * - ``PLOAM_TX_DATA``\ k
     - 31:0
     - ``message``
     - bytes 4k to 4k + 3 of the staged message, byte 4k in bits 31:24
   * - ``PLOAM_DEFAULT``\ k
     - 31:0
     - ``message``
     - bytes 4k to 4k + 3 of the default message of the bank in force
   * - ``ALLOC_ENTRY``\ a
     - 13:0
     - ``alloc_id``
     - Alloc-ID of T-CONT a
   * - ``ALLOC_ENTRY``\ a
     - 16
     - ``random_delay``
     - a burst whose first allocation has this Alloc-ID is a serial-number
       response and is delayed by the delay of the pair in force
   * - ``ALLOC_ENTRY``\ a
     - 31
     - ``valid``
     - the entry takes part in the match
   * - ``PORT_ENTRY``\ p
     - 15:0
     - ``port_id``
     - XGEM Port-ID
   * - ``PORT_ENTRY``\ p
     - 16
     - ``omci``
     - frames of this port carry ``omci`` in TUSER
   * - ``PORT_ENTRY``\ p
     - 18:17
     - ``key_type``
     - key type of the port, 0 none, 1 unicast, 2 broadcast, 3 reserved
       (taken as none)
   * - ``PORT_ENTRY``\ p
     - 31
     - ``valid``
     - frames of this port are delivered

The PLOAM receive window reads the head message, and reading changes
nothing. While the FIFO is empty, ``PLOAM_RX_DATA``\ k reads 0. A message
that arrives while software reads the head does not change the head, so
software reads ``count``, reads the words it needs and then pops.

The PLOAM transmit window stages one message in ``PLOAM_TX_DATA``. A write
of ``PLOAM_TX_CTRL.send`` appends it whole to the transmit FIFO, and a write
of ``PLOAM_TX_CTRL.default`` commits it whole, with ``SN_DELAY.delay``, as
the serial-number pair in force. Both bits in one write do both. A send
while the FIFO holds ``ploam_tx_depth`` messages is refused, and so is a
commit while ``SN_PAIR.busy`` is set. Each refusal raises PLOAM_TX_REFUSED.
The upstream framer sends the messages as the PLOAMu section describes, and
``PLOAM_TX_STATUS`` reads how many wait.

The key window loads the key slots of XGEM decryption. Software writes the key
into ``KEY_DATA0`` to ``KEY_DATA3`` and then writes ``KEY_COMMIT`` with the
slot and the valid bit. In one line cycle the commit copies the staged key and
the valid bit into the slot, and then sets the staged key to 0. A commit with
``valid`` 0 clears the slot to key 0 and valid 0. Keys are never read back.
``KEY_DATA``\ k and ``KEY_COMMIT`` read 0, and ``KEY_STATUS`` gives only the
valid bits. The cycle from which a commit applies to frames is given under Key
changes. A line reset clears the four slots and the staged key, and an APB
reset alone keeps both.

Tables
~~~~~~

The Alloc-ID table has ``alloc_ids`` entries and the Port-ID table
``xgem_ports`` entries. Each register holds a whole entry, so one write
replaces an entry at once. An allocation structure or XGEM header that reaches
the lookup after the write has completed sees the new entry. One that reached
it earlier sees the old entry. Either way it sees one whole entry and never a
mix. An Alloc-ID matches the valid entry that holds it. The index of the
matching entry is the T-CONT index used upstream. When two valid entries hold
the same Alloc-ID, the entry with the lowest index is used. An XGEM frame
whose Port-ID several valid entries hold is delivered once, with OMCI set when
any of them has it and with the bitwise OR of their key types. Both tables
are empty after a line reset.

Counters
~~~~~~~~

Every counter is 32 bits, wraps at 2^32 and is cleared by a line reset.
Writing 1 to ``SNAPSHOT.take`` copies every counter, in one line cycle, into
the registers that software reads, so a set of reads is consistent. A
snapshot holds every event that occurred before its ``SNAPSHOT`` write
started and none that occurred after the write completed.

.. list-table:: Counters (values as of the last snapshot)
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x300
     - ``FRAMES_ACCEPTED``
     - frames whose HLend was accepted
   * - 0x304
     - ``HLEND_CORRECTED``
     - HLends accepted after correction
   * - 0x308
     - ``HLEND_FAILS``
     - frames dropped because their HLend was not accepted
   * - 0x30C
     - ``ALLOC_CORRECTED``
     - allocation structures accepted after correction
   * - 0x310
     - ``ALLOC_FAILS``
     - allocation structures dropped as uncorrectable or errored
   * - 0x314
     - ``ALLOC_MATCHED``
     - allocation structures that matched a valid Alloc-ID entry
   * - 0x318
     - ``CHAIN_ORPHANS``
     - chained allocations with no burst to join
   * - 0x31C
     - ``FWI``
     - matched allocations with the FWI bit set
   * - 0x320
     - ``BURSTS_DROPPED``
     - bursts dropped because the PHY took no more grants
   * - 0x324
     - ``ALLOCS_DROPPED``
     - bursts dropped because the allocation queue was full
   * - 0x328
     - ``PLOAM_RECEIVED``
     - PLOAM messages kept in the receive FIFO
   * - 0x32C
     - ``PLOAM_ERRORED``
     - kept PLOAM messages with ``errored`` set
   * - 0x330
     - ``PLOAM_DROPPED``
     - PLOAM messages for this ONU dropped because the FIFO was full
   * - 0x334
     - ``XGEM_DELIVERED``
     - XGEM frames that left on the XGEM stream
   * - 0x338
     - ``XGEM_ERRORED``
     - XGEM frames that left on the XGEM stream with ``errored`` set
   * - 0x33C
     - ``XGEM_IDLE``
     - idle XGEM frames
   * - 0x340
     - ``XGEM_OTHER_PORT``
     - XGEM frames of ports with no valid entry, dropped
   * - 0x344
     - ``XGEM_HDR_CORRECTED``
     - XGEM headers accepted after correction
   * - 0x348
     - ``XGEM_LOSS_HEC``
     - delineation lost on an uncorrectable XGEM header
   * - 0x34C
     - ``XGEM_LOSS_ERRORED``
     - delineation lost on an XGEM header with a byte from an
       uncorrectable codeword
   * - 0x350
     - ``XGEM_LOSS_PLI``
     - delineation lost on a PLI past the end of the payload
   * - 0x354
     - ``GRANTS_REJECTED``
     - allocation lists dropped because the PHY rejected or flushed their
       grant
   * - 0x358
     - ``PACKETS_BUILT``
     - upstream packets taken whole by the PHY
   * - 0x35C
     - ``BURSTS_SENT``
     - SENT outcomes
   * - 0x360
     - ``BURSTS_UNDERRUN``
     - UNDERRUN outcomes
   * - 0x364
     - ``BURSTS_ABANDONED``
     - ABANDONED outcomes
   * - 0x368
     - ``LENGTH_MISMATCHES``
     - outcomes with ``length_mismatch`` set
   * - 0x36C
     - ``BUDGET_CUTS``
     - fragments cut because they broke their allocation's budget
   * - 0x370
     - ``PLOAM_SENT``
     - PLOAMu messages sent from the transmit FIFO
   * - 0x374
     - ``PLOAM_DEFAULT_SENT``
     - PLOAMu messages sent as a default message
   * - 0x378
     - ``SN_PAIRS_USED``
     - accepted bursts that took the delay of the serial-number pair in
       force

``TCONT_LOST``\ a counts the bursts with an allocation of T-CONT a that ended
UNDERRUN or ABANDONED. ``TCONT_LOST_BYTES``\ a counts the SDU bytes that
those bursts carried for T-CONT a, as given under Events. Both are 32 bits,
wrap, and are copied by the same snapshot as the counters above.

The counters of XGEM decryption follow the same rules and are copied by the
same snapshot.

.. list-table:: Decryption counters (values as of the last snapshot)
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x500 + 4s, s = 0 to 3
     - ``XGEM_DECRYPTED``\ s
     - XGEM frames decrypted with key slot s that left on the XGEM stream
   * - 0x510
     - ``XGEM_DROP_KEY_RESERVED``
     - XGEM frames dropped for key index 3
   * - 0x514
     - ``XGEM_DROP_KEY_INVALID``
     - XGEM frames dropped because their key slot was not valid
   * - 0x518
     - ``XGEM_DROP_KEY_TYPE``
     - XGEM frames dropped because their port's key type was none or
       reserved

Framing sublayer interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``IRQ_STATUS`` and ``IRQ_ENABLE`` work as the PHY's. Each event sets its bit
a few line cycles after it occurs, a bit stays set until software writes 1
to it, and an event in the cycle of the clearing write keeps the bit set.
The framing sublayer's interrupt is high while any bit is set in both
registers, and it reaches the ``pclk`` domain through a two-stage
synchronizer.

.. list-table:: Events
   :header-rows: 1

   * - Bit
     - Event
     - Raised when
   * - 0
     - HLEND_FAIL
     - a frame is dropped because its HLend was not accepted
   * - 1
     - PLOAM_RECEIVED
     - a PLOAM message is kept in the receive FIFO
   * - 2
     - PLOAM_ERRORED
     - a PLOAM message is kept with ``errored`` set
   * - 3
     - PLOAM_RX_OVERFLOW
     - a PLOAM message is dropped because the receive FIFO is full
   * - 4
     - ALLOC_FAIL
     - an allocation structure is uncorrectable
   * - 5
     - CHAIN_ORPHAN
     - a chained allocation has no burst to join
   * - 6
     - FWI
     - a matched allocation has the FWI bit set
   * - 7
     - BURST_DROPPED
     - a burst is dropped because the PHY takes no more grants
   * - 8
     - ALLOCS_DROPPED
     - a burst is dropped because the allocation queue is full
   * - 9
     - XGEM_LOSS
     - XGEM delineation is lost for the rest of a frame, for any of the
       three reasons counted
   * - 10
     - XGEM_ERRORED
     - an XGEM frame is delivered with ``errored`` set
   * - 11
     - PLOAM_TX_REFUSED
     - a PLOAM send or default commit is refused, because the transmit FIFO
       is full or ``SN_PAIR.busy`` is set
   * - 12
     - GRANT_REJECTED
     - the PHY rejects or flushes a grant, and its allocation list is dropped
   * - 13
     - BURST_UNDERRUN
     - a burst ends UNDERRUN
   * - 14
     - BURST_ABANDONED
     - a burst ends ABANDONED
   * - 15
     - LENGTH_MISMATCH
     - an outcome has ``length_mismatch`` set
   * - 16
     - BUDGET_CUT
     - a fragment from the SDU source breaks its allocation's budget
   * - 17
     - SN_PAIR_USED
     - an accepted burst takes the delay of the serial-number pair in force
   * - 18
     - XGEM_KEY_DROP
     - an XGEM frame is dropped by XGEM decryption, for any of the three
       reasons counted

Framing sublayer software header
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sw/hbl_xgtc_regs.h`` gives the offsets, field masks and shifts of this
map for C, as offsets within the framing sublayer's window.
