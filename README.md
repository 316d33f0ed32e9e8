# Hamble-ONU

Hamble-ONU is the PHY adaptation layer and the XGTC framing sublayer of a
10-gigabit PON ONU in SystemVerilog, for XG-PON and XGS-PON at a datapath
width of 32 or 64 bits. It has two tops. `hbl_onu_phy` is the PHY alone,
from the SerDes word interface to the XGTC frame boundary. `hbl_onu` joins
it to the framing sublayer `hbl_xgtc` and runs from the SerDes to the XGEM
stream and the SDU source of the SoC's queue manager. An SoC instantiates
one or the other.

Downstream the PHY locks to the 9.95328 Gb/s frame, decodes the PSBd,
descrambles, corrects all 627 RS(248,216) codewords of every frame at line
rate and delivers the XGTC frame. Upstream it times each granted burst from
the arrival of its downstream frame and builds it bit exactly with
preamble, delimiter, RS(248,232) parity and scrambling. A time-of-day unit
keeps the local time, drives a 1PPS output and timestamps the PSBd of a
programmed superframe. In `hbl_onu` the framing sublayer parses the XGTC
header, keeps this ONU's PLOAM messages for software, delivers the XGEM
frames of enabled ports on an AXI4-Stream master, decrypting the payload of
encrypted frames with AES-128 in counter mode, turns the bandwidth map
into the PHY's grants and builds the XGTC content of every issued burst
from the SDU source. Each block has its own APB4 register file.

The `ID` registers read the block identifiers 0x4842 (`hbl_onu_phy`) and
0x4858 (`hbl_xgtc`) with the release number 1.2.1, and `BUILD` reads the
configuration the PHY was built with. Release 1.2.1 mends the frame arrival
after a change from compatibility to internal mode with no line reset,
which left the slips made before the change out of every burst's timing and
the captured time of day, and times `rx_sd` as the line input it is
specified as. Release 1.2 added AES-128 decryption of XGEM payloads to
`hbl_onu` and left the PHY as in release 1.1 but for its release number.
Release 1.1 added the framing sublayer and `hbl_onu`, and the start
reference of the PHY's grant descriptor, which leaves the PHY as in release
1.0.1 while it is 0. Its RTL is that of commit f166545, on which its
closure runs below were made.

The PHY:

```
            rx_sd                                                  m_axis_*
 rx_data  +---------+  +------------+  +-----------+  +-------------+  +------------+
 -------->| aligner |->| frame sync |->| PSBd +HEC |->| descrambler |->| RS decoder |--+
 rx_slip  +---------+  +------------+  +-----------+  +-------------+  +------------+  |
 <--------     |             | loss (side path around the decoder)                     |
               |             +--------------------------------------+   +----------+   |
               |                                                     +-->| delivery |<--+
               |                                                         +----------+
               |          status, events, counters                           |
               +--------------------------+----------------------------------+
                                          v                          +-------+
                           +-----------------------------+           | stats |
  APB4 (pclk) <----------->| APB slave | CDC | registers |<----------+-------+
  irq         <------------+-----------------------------+
                              |   ^          |        ^
           PSync mark, SFC    |   |          v        |
   frame sync/PSBd ---------+-|---|----> +---------+  |  pps, tod_sec, tod_ns
                            | |   +------| time of |--+---------------------->
                            | |          |   day   |
                            v v          +---------+
 grant_req  +-----------------+  bursts  +--------------------------------+  tx_data
 ---------->| grant scheduler |--------->| burst builder: payload buffer, |--------->
 grant_rsp  | queue, frame    |<---------| preamble, delimiter, RS(248,   |  tx_en
 <----------| table, checks   | outcomes | 232) encoder, scrambler, shift |--------->
            +-----------------+          +--------------------------------+
                                 s_axis_* (2W bits) ---^        ^--- tx_strobe
```

The subsystem `hbl_onu`:

```
            +------------------------------- hbl_xgtc ---------------------------------+
            |                                                                           |
 XGTC frame | +---------------+ payload +-------------------+  +------------------+     |  m_xgem_*
 (W bits,   | | frame parser: |-------->| XGEM delineation, |->| XGEM decryption, |--------->
  no ready) | | HLend, header,|         | Port-ID table     |  | AES-128 CTR      |     |
 ---------->| | PLOAMd, errors|         +-------------------+  +------------------+     |
     ^      | +---------------+                                                         |
     |      |    |         | PLOAMd     +--------------------+                          |
     |      |    |         +----------->| PLOAM receive FIFO |<--> registers <---------------> APB4
     |      |    | allocation           +--------------------+                          |   (paddr[12] = 1)
     |      |    v structures                                                           |
     |      | +---------------------+ allocation +-----------------------------+        |  sdu_req
     |      | | bandwidth map:      |  lists     | upstream framer: header,    |------------>
     |      | | Alloc-ID table,     |----------->| PLOAMu FIFO, DBRu, XGEM     |        |  s_sdu_* (2W)
     |      | | bursts and chains,  |            | transmit, idle fill, BIP-32 |<------------
     |      | | random delay, queue |            +-----------------------------+        |  dying_gasp
     |      | +---------------------+               ^  verdicts and   | payload (2W)    |
     |      +-----------|---------------------------|--outcomes-------|-----------------+
     |                  | grant_req                 | grant_rsp       | s_axis_*
     |      +-----------v---------------------------+-----------------v-----------------+
     +------| hbl_onu_phy: downstream, upstream, time of day, registers (paddr[12] = 0) |
            +---------------------------------------------------------------------------+
              rx_data, rx_sd, rx_slip   tx_data, tx_en, tx_strobe   pps, tod_*   irq (either block)
```

## Features

PHY features (both tops):

- Four builds from one configuration struct, `hbl_pkg::hbl_cfg_t`:
  XG-PON and XGS-PON, each at W = 32 (311.04 MHz) and W = 64 (155.52 MHz).
- PSync search at every bit offset in parallel with a programmable Hamming
  distance of 0 to 4, four sync candidates, programmable confirm and loss
  counts, loss of signal from signal detect or a run of words without
  transitions, and a bit-slip compatibility mode.
- BCH(63,51) plus parity HEC on the SFC and PON-ID, correcting two bit
  errors and detecting three, with SFC prediction, jump and PON-ID change
  events, and discard of frames whose SFC fails.
- x^58+x^39+1 descrambler seeded from the SFC.
- RS(248,216) decoder at line rate with a fixed latency, an uncorrectable
  codeword passed unaltered and flagged.
- AXI4-Stream delivery of the XGTC frame with start of frame, SFC and
  per-codeword status in TUSER, and truncation on loss of signal.
- Statistics with atomic snapshots, and a bit-error estimate with
  signal-fail and signal-degrade thresholds.
- Upstream grant queue of grants x (delay frames + 1) entries, a frame-time
  table of the last delay frames + 2 downstream frames, checks at one grant
  a cycle (unknown frame, bad profile, late, overlap with the previous burst
  including laser lead and lag) and a verdict and an outcome for every
  grant, in order.
- Burst builder holding eight bursts, with a 2W-bit AXI4-Stream payload
  slave prefetched from issue, preamble and delimiter from a double-buffered
  table of 2 to 8 profiles, RS(248,232) with a shortened last codeword, the
  x^58+x^39+1 scrambler, and two bursts merged in one transmit word.
  XG-PON follows the gearbox's one-in-four strobe.
- Loss of sync, a stopped line clock or clearing the upstream enable
  flushes the grants and abandons held bursts; the line-clock stop forces
  `tx_en` low from the APB domain.
- Time of day in seconds, nanoseconds and a 44-bit fraction, with rate,
  phase and set commands, 1PPS, and a capture of the PSBd arrival of a
  programmed superframe, or a missed status.
- APB4 registers behind a handshake clock crossing, with sticky interrupts,
  PSLVERR while the line domain is in reset, and a time-out when the line
  clock stops. Read-only `ID` (block identifier and release number) and
  `BUILD` (configuration) registers.

Framing sublayer features (`hbl_onu` only):

- APB address bit 12 selects the framing sublayer's registers
  (`sw/hbl_xgtc_regs.h`). Both blocks use the same APB slave, clock crossing
  and interrupt units, each with its own instance and configuration, and the
  two interrupts are combined into one.
- HLend decoding (two errors corrected, three detected), the header cut
  into allocation structures, PLOAM messages and payload, realigned where a
  field starts inside a beat, every field that holds a byte of an
  uncorrectable codeword marked, and a frame with a bad HLend or an
  overlong header dropped whole.
- PLOAM messages for the ONU-ID or the broadcast ONU-ID kept whole with
  their SFC and errored mark in a receive FIFO of 2 to 16 messages that
  software reads.
- XGEM delineation at one header per 8 bytes at both widths, at the 4-byte
  alignment of XG-PON or the 8-byte alignment of XGS-PON, whose payload
  ends before the FS trailer, a Port-ID table of 4 to 128 entries with OMCI
  marks, and an AXI4-Stream master with Port-ID, key index, options, LF,
  OMCI, errored, SFC and the header's position in TUSER. Delineation ends
  for the rest of a frame on an uncorrectable header, a header with a byte
  from an uncorrectable codeword or a PLI past the payload, each counted.
- A bandwidth map with an Alloc-ID table of 2 to 32 T-CONTs, StartTime and
  GrantSize in words (XG-PON) or 16-byte blocks (XGS-PON), bursts opened
  by StartTime and chained by 0xFFFF, one grant descriptor a burst with the
  start reference set, so that StartTime marks the first word after the
  delimiter, and an allocation queue of `max_allocs` x (delay frames + 2)
  entries. Bursts or allocations beyond what the PHY or the queue takes are
  dropped whole and counted.
- Serial-number responses delayed by a delay that software chooses and
  commits with their default PLOAM message as one pair, in two banks. A
  burst takes the pair in force when it closes and keeps its bank until its
  PLOAMu is built, a commit is refused while that bank is held, and the
  delay is never clamped. The block has no random-delay generator.
- An upstream framer that pairs the PHY's verdicts with the allocation
  lists, asks the SDU source once per allocation of every issued grant and
  several allocations ahead, and builds each packet (XGTC header with Ind,
  PLOAMu from a transmit FIFO or the default message of the burst's pair,
  DBRu with CRC-8, XGEM frames padded with 0x55 to 4 bytes in XG-PON or 8
  in XGS-PON, fragments cut to the budget, idle fill down to a frame of
  PLI 0, BIP-32) at exactly the descriptor's length. Outcomes are counted
  per burst, and the bursts and SDU bytes lost to UNDERRUN or ABANDONED per
  T-CONT, through one shared adder. The byte totals of built allocations
  wait for their burst's outcome in a FIFO as deep as the allocation queue
  (three register-file macros in the shipped builds), and the next
  allocation waits to close while that FIFO is full.
- XGEM decryption with AES-128 in counter mode (FIPS PUB 197, ITU-T
  G.987.3 clause 15, G.9807.1 clause C.15.4) of every frame sent with key
  index 1 or 2, in a stage that takes a beat every cycle and adds 12 cycles
  to the XGEM stream (22 in all). Four key slots hold the first and second
  unicast and broadcast keys. Software loads them through staging
  registers and a commit, and reads back only their valid bits. The key
  index and the key type of the port's Port-ID entry select the slot, and a
  frame keeps the key it took at its first beat. A frame with key index 3,
  a key type of none or reserved, or a slot that is not valid is dropped
  whole, counted by cause and raises an interrupt. Decrypted frames are
  counted per slot, and the delivered and errored counters count the
  packets that leave the port.

The ports and registers are specified in `doc/interface.rst`, and
`sw/hbl_onu_phy_regs.h` and `sw/hbl_xgtc_regs.h` give the register maps
for C. The design review findings are kept in `doc/design_review.rst` and
the test plan in `doc/test_plan.rst`.

## Build and test

The test command is

```
make ci
```

It runs `make lint` (Verilator and slang on each of the four builds and
the two parameter-range configurations, for `hbl_onu_phy` and for
`hbl_onu`), `make test` (unit testbenches,
top-level tests and model checks), `make elab` (synthesis read of each
configuration, checking for latches, loops and undriven or multiply driven
nets), `make formal` (the proofs of the frame synchronizer, the grant
scheduler, XGEM delineation, the framing sublayer's allocation lists and
packet lengths and the decryption stage's keystream, and the same
properties in the simulator), the coverage record
and `make mutants`, and ends with a line `N passed, N failed`. Verilator
runs every test in `dv/tests.list`, including the top-level tests of the
parameter-range configurations. The simulator runs every unit testbench
and the top-level tests named in `dv/tests_sim.list`, one of each kind per
width, because running the whole list in both would double the CI time for
little more checking; `make test-all` runs the whole list in both. To keep
a two-job CI run within its time, the simulator's runs at W = 32 of the
kinds that it also runs at W = 64 are left to `make test-all`, except those
of the throughput, lock, decoy and capture targets, the compatibility mode,
FEC, line errors and the loss at a PSync: `ds_lof_los_w32`, `irq_w32`,
`ds_truncation_short_w32`, `reset_mid_traffic_w32`, `sync_ctrl_w32`,
`tod_resets_w32`, `tod_pps_w32`, `regs_random_xgpon_w32`,
`regs_profiles_w32`, `reset_line_mid_access_xgpon_w32`, and at
`xgpon_w32` the upstream runs `us_random_short`, `us_two_per_word`,
`us_boundaries`, `us_queue_full`, `us_frame_span`, `us_loss`,
`us_clock_stop`, `us_line_reset`, `us_apb_reset`, `us_payload_errors` and
`us_profile_commit`. Each still runs in Verilator in CI.

Verilator measures line and branch coverage in the runs of every unit
testbench, which CI builds with coverage in place of a plain run, and `make
coverage` measures the whole list. Of the top-level tests, those marked
`line` in `dv/tests_coverage.list` are built with coverage of the framing
sublayer's files only, and the others named there run plain. Like every
harness run, they count the cover points of the test plan, listed with
their scope in `dv/cover_points.list`. The coverage record fails on a
figure below 90 %, for the whole RTL or for the RTL of the framing
sublayer and `hbl_onu` or for that of decryption on its own, or on a bin
of its scope with no hit.
`make mutants` applies each planted fault to a copy and runs its test in
the simulator (a unit testbench, or a subsystem test for a fault in the
two tops), which tells sources it refuses from a failed run, and in CI each
fault takes the simulator's passing record of its own test as the
baseline. A test that fails for a known reason is named in
`dv/tests_known.list`, reported as KNOWN and listed under known issues
below.

`make synth` synthesizes the four builds of `hbl_onu_phy` and of
`hbl_onu`, and `make pnr` lays out each of them whole (`make pnr-gate` runs
each routed netlist from unknown state through reset and one harness
test). Neither is part of CI.
The tools, their versions and which one runs each step are described in
`tools/README.rst`.

| Folder | Content |
|---|---|
| `rtl/` | the design, with the file lists `rtl/hbl_onu_phy.f` (the PHY), `rtl/hbl_xgtc.f` (the framing sublayer) and `rtl/hbl_onu.f` (both and the subsystem top) |
| `dv/` | unit testbenches, the C++ reference model and top-level harness, formal proofs, mutants, gate-level benches, test inputs in `dv/tests/cases/` |
| `doc/` | specification, design review and test plan |
| `syn/` | build wrapper, constraints, and the layout configuration and table script in `syn/pnr/` |
| `sw/` | register headers of the PHY and of the framing sublayer |
| `tools/` | tool-specific make include and scripts |

## Measured results

The results below come from `make ci` of this release's RTL and the make
targets named.

| Result | W = 32 | W = 64 | Measured by |
|---|---|---|---|
| RS decode latency, the same for every codeword and checked against the limit 3P | 163 cycles (limit 186) | 85 cycles (limit 93) | `make test ONLY='rs_%'` |
| 20 frames with 16 symbol errors in every codeword, delivered bit-identical to the model | passed, both builds | passed, both builds | `make test ONLY='ds_throughput_%'` |
| sync at the second PSync from every bit offset, internal and bit-slip mode, with a deserializer that meets the latency contract at a slip | passed, both builds | passed, both builds | `make test ONLY='ds_lock_offsets_%'` |
| three decoys per frame, sync at the second true PSync | passed, both builds | passed, both builds | `make test ONLY='ds_decoys_x%'` |
| 200 frames with four to eight decoys per frame, no false lock | passed, both builds | passed, both builds | `make test ONLY='ds_decoys_dense%'` |
| signal loss at every word of a codeword, TLAST and truncated on the last complete codeword | passed, both builds | passed, both builds | `make test ONLY='ds_truncation%'` |
| 10,000 random grants per build, first preamble bit and both `tx_en` edges on the bit the model predicts | exact for every burst: XG-PON 8,333 of 8,333, XGS-PON 8,819 of 8,819 | exact for every burst: XG-PON 8,396 of 8,396, XGS-PON 8,818 of 8,818 | `make test ONLY='us_random_%'` |
| PSBd timestamp equal to the model to the bit, internal and bit-slip mode | passed, both builds, six captures a run | passed, both builds, six captures a run | `make test ONLY='tod_capture_%'` |
| burst timing and timestamp after more than 2W slips since the line reset | 96 of 96 bursts exact after 115 slips (XG-PON), 6 of 6 captures after up to 105 slips (XGS-PON) | 96 of 96 bursts exact after 232 slips (XGS-PON), 6 of 6 captures after up to 216 slips (XG-PON) | `make test ONLY='slip_%'` |
| burst timing and timestamp after a change from compatibility to internal mode in hunt, with the slips kept and no line reset, one internal-mode sync with the arrival offset d at W or more and one below W | 60 of 60 bursts exact (36 after the internal-mode syncs) and 4 of 4 captures, both builds; through `hbl_onu` 16 of 16 bursts exact (d = 17 and 44) and 4 of 4 captures | 60 of 60 bursts exact (36 after the internal-mode syncs) and 4 of 4 captures, both builds; through `hbl_onu` 16 of 16 bursts exact (d = 53 and 78) and 4 of 4 captures | `make test ONLY='slip_mode_change_% slip_tod_mode_change_% onu_slip_tod_mode_change_% onu_slip_mode_change_%'` |
| bit errors at 1e-6 to 3e-4, bursts of random bits and losses of signal at random words, every beat, counter and flag equal to the model | passed, both builds | passed, both builds | `make test ONLY='ds_line_errors_%'` |
| bit-slip lock, line reset in mid-traffic and a second bit-slip lock: sync at the second PSync, frames delivered, timestamps to the bit | passed (XG-PON) | passed (XGS-PON) | `make test ONLY='ds_lock_line_reset_% tod_slip_line_reset_%'` |
| APB resets alone under downstream traffic, every beat equal to the model | passed (XG-PON) | passed (XGS-PON) | `make test ONLY='ds_apb_reset%'` |
| grants on every frame across the SFC wraparound and a forward and a backward SFC jump, every burst exact | passed (XG-PON) | passed (XGS-PON) | `make test ONLY='us_sfc_edges_%'` |
| `ID` reads 0x4842 and release 1.2.0, `BUILD` the configuration, at the four builds tested, and the framing sublayer's `ID` 0x4858 and release 1.2.0 through `hbl_onu` | passed | passed | `make test ONLY='regs_id% onu_tables_%'` |
| parameter-range minimum (XG-PON, W = 32, 4 grants, no delay frames, 2 profiles, PSync distance 0): lock from random offsets in both modes, frames with 16 errors in every codeword bit-identical, 300 random grants, a full queue, timestamp captures, random register accesses with the build's limits | passed: 283 of 283 random bursts and 5 of 5 queue-full bursts exact | | `make test ONLY='range_min_% regs_%_range_min.%'` |
| parameter-range maximum (XGS-PON, W = 64, 64 grants, four delay frames, 8 profiles, PSync distance 4): the same, and a delay change with grants pending | | passed: 269 of 269 random bursts, 321 of 321 queue-full bursts and 138 of 138 bursts across delay changes exact | `make test ONLY='range_max_% regs_%_range_max.%'` |
| framing sublayer downstream through `hbl_onu`: random frames with bit errors, every XGEM frame for the ONU delivered once and bit-identical, every PLOAM in the FIFO, every grant descriptor, drop and counter as the model's | passed, both builds, 80 frames each | passed, both builds, 80 frames each and 200 at XGS-PON | `make test ONLY='onu_ds_random_%'` |
| back-to-back minimum XGEM frames over whole frames, none lost | passed, both builds | passed, both builds | `make test ONLY='onu_ds_line_rate_%'` |
| framing sublayer upstream through `hbl_onu`: random maps with chains, DBRu and PLOAMu, every burst's bits, edges and verdict as the model's, every SDU of a sent burst rebuilt by the model's OLT receiver once and in order, counters and lost bytes as the model's | passed, both builds, 200 frames each | passed, both builds, 200 frames each | `make test ONLY='onu_us_random_%'` |
| back-to-back 1- to 8-byte SDUs filling full-frame grants, source at 40 cycles, `ISSUE_LEAD` at the stated minimum: no UNDERRUN | passed, both builds | passed, both builds (XGS-PON also with eight allocations a burst) | `make test ONLY='onu_us_line_rate_%'` |
| StartTime 0, 1 and near the frame end at 0, 1, 2 and 255 repeats with the start reference, first bit after the delimiter at 32 StartTime | passed, both builds | passed, both builds | `make test ONLY='onu_start_ref_% us_start_ref_%'` |
| serial-number pairs through `hbl_onu`: StartTime 0, mid-frame and 9,719 with committed delays up to the largest, each response at exactly its delay and descrambled with the map's StartTime, carrying its pair's message, a pair used again, a commit between two grants, a refused commit | passed, both builds | passed, both builds | `make test ONLY='onu_random_delay_% onu_bwmap_pair_%'` |
| PON-mode rules through `hbl_onu`: every PLI modulo the alignment with 0x55 padding, headers up to the payload end and the XGS-PON trailer, PLI past the payload end, StartTime 0, 1 and 9,719 and GrantSize up to the largest the PHY takes with every burst to the bit | passed, both builds | passed, both builds | `make test ONLY='onu_ds_align_% onu_ds_tail_% onu_us_grant_edges_%'` |
| start-reference grants at F - 1, F, F + 3,733 - 1 (XG-PON) or F + 14,930 - 1 (XGS-PON) and one past, and bursts past the upstream frame end to the bit | passed (XG-PON) | passed (XGS-PON) | `make test ONLY='us_start_ref_limits_%'` |
| the PHY's throughput (20 frames with 16 errors in every codeword), lock (eight random bit offsets in each mode, three decoys a frame, 20 frames of four to eight decoys) and timestamp targets through `hbl_onu`, checked at its ports and registers | passed, both builds | passed, both builds | `make test ONLY='onu_phy_targets_% onu_lock_% onu_decoys_% onu_tod_capture_%'` |
| lock from every bit offset in both modes (32 or 64 syncs a run, each at the second PSync) and 200 frames of four to eight decoys through `hbl_onu`, run once by hand on this release's RTL with lines like those of `onu_lock_offsets_*` and `onu_decoys_dense_*` set to every offset and 200 frames | passed, both builds; 200 frames: 10 locks, as the oracle, no counter past the oracle's | passed, both builds; 200 frames: 10 locks, as the oracle, no counter past the oracle's | `make test ONLY='onu_lock_% onu_decoys_dense_%'` with those lines |
| the burst-timing target through `hbl_onu`: 10,016 grants from dense random bandwidth maps, first preamble bit, both `tx_en` edges and every bit of every issued burst as the model predicts | exact for every issued burst: XG-PON 9,471 of 9,471, XGS-PON 9,543 of 9,543 (the rest rejected as LATE or OVERLAP, as predicted) | exact for every issued burst: XG-PON 9,471 of 9,471, XGS-PON 9,543 of 9,543 | `make test ONLY='onu_us_timing_%'` |
| planted faults (the 137 live rows of `dv/mutants/mutants.tsv`, deliberate test bugs, M154 to M165 drawn over the decryption units), each run against its test in the simulator (a unit testbench, or `onu_start_ref_xgspon_w64` or `onu_ds_hec_xgspon_w64` for the tops) | 130 killed, 5 proved equivalent (`dv/mutants/equivalent/M32.eqy`, `M49.eqy`, `M54.eqy`, `M96.eqy`, `M121.eqy`), 2 survivors waived with their reasons (M69, M92) | | `make mutants` (in `make ci`) |
| frame synchronizer hysteresis and the compatibility-mode lock phase, proved by k-induction at the full frame length | proved | proved | `make formal` |
| grant scheduler: queue and response order, room, check edge, issue and LATE bounds, proved by k-induction in the four-grant build and in the same build with one delay frame (8 grants, 3 table entries) | proved (XG-PON), ten tasks, the longest 60 s | | `make formal` |
| RTL line and branch coverage over the unit testbenches and the `line` tests of `dv/tests_coverage.list`, the RTL of the framing sublayer and `hbl_onu` and that of decryption also on their own, and the test plan's cover points over them and the other tests of that list | 99.4 % of line points (1,200 of 1,207), 99.6 % of branch points (1,389 of 1,394); framing sublayer and `hbl_onu` 98.9 % (360 of 364) and 99.3 % (606 of 610); decryption 100 % (57 of 57) and 100 % (68 of 68); 394 of 394 bins of scope `ci` | | `make ci` (record `build/cov/coverage.result`) |
| the same over every Verilator run of `dv/tests.list` (485 runs, all passed), with every cover-point bin of scope `full` or `ci` | 99.8 % of line points (1,204 of 1,207), 99.7 % of branch points (1,394 of 1,398); framing sublayer and `hbl_onu` 99.2 % (361 of 364) and 99.3 % (606 of 610); decryption 100 % (57 of 57) and 100 % (68 of 68); 486 of 486 bins | | `make coverage JOBS=2` at fa0d82d, release 1.2's RTL (record `build/coverage/coverage.result`) |
| every test of `dv/tests.list` in Verilator and the simulator (974 records) | 974 passed, 0 failed. In a first run with twelve jobs on the eight cores, the simulator's runs of `onu_us_timing_xgpon_w32` and `onu_us_timing_xgspon_w32` reached their 1,200 s limit; with eight jobs they passed in 973 s and 1,012 s | | `make test-all` at fa0d82d, release 1.2's RTL, with the records that the first run had not reached and those of `onu_ds_random`, whose stimulus changed after it, run at 9e1c07e |

### Release 1.1

Release 1.1 was closed on the RTL of commit f166545, which is the RTL that
its layouts were made from (commit d488ee0). Its final runs:

| Run | Result | Measured by |
|---|---|---|
| every test of `dv/tests.list` in Verilator and the simulator | 908 passed, 1 failed: the simulator's run of `us_random_xgpon_w32` reached its 1,800 s limit on a machine running three jobs beside two layouts, and passed in 308 s when run again alone | `make test-all JOBS=3` at f166545 |
| line and branch coverage and cover points over every Verilator run of the list | passed: 99.7 % of line points (1,140 of 1,143), 99.7 % of branch points (1,322 of 1,326), framing sublayer and `hbl_onu` 99.0 % (297 of 300) and 99.3 % (534 of 538), 453 of 453 bins of scope `full`, 454 runs passed | `make coverage JOBS=2` at f166545 |
| synthesis, layout and gate-level runs of both tops in the four builds | every layout routed with no router violation and no negative slack at WC and BC; every routed `hbl_onu_phy` netlist proved equal to its RTL; no answer from the equivalence check of the routed `hbl_onu` netlists (see below); `make pnr-gate` 8 of 8 records for each top | `make synth`, `make pnr`, `make pnr-gate` at d488ee0 |
| `make ci`, two jobs on two cores | 652 passed, 1 failed (the planted-fault record, corrected after it) in 62.8 minutes | `.ci/run` at 6136fc7 |

Synthesis at the ASAP7 slow corner (RVT cells, the 128x64 1R1W register-file
macro, APB clock 100 MHz asynchronous to the line clock), of the RTL of
this release. The slack is the synthesis estimate after placement and
clock tree. The macros are the RS delay buffer (1), the payload buffer (1
at W = 32, 2 at W = 64) and the grant queue (4).

| Build | Line clock | Cells | Registers | Area (µm²) | Macros | Worst setup slack | Measured by |
|---|---|---|---|---|---|---|---|
| XG-PON, W = 32 | 311.04 MHz | 86,208 | 17,186 | 15,072 | 6 | +30 ps | `make synth` |
| XG-PON, W = 64 | 155.52 MHz | 114,134 | 19,009 | 19,062 | 7 | +1,243 ps | `make synth` |
| XGS-PON, W = 32 | 311.04 MHz | 83,202 | 17,067 | 14,776 | 6 | +74 ps | `make synth` |
| XGS-PON, W = 64 | 155.52 MHz | 111,218 | 18,884 | 18,688 | 7 | +1,312 ps | `make synth` |

The worst path of each unit, as the slack at its endpoints with an ideal
clock (`make synth`, file `build/synth/<build>/units.txt`), in ps:

| Unit | XG-PON W = 32 | XG-PON W = 64 | XGS-PON W = 32 | XGS-PON W = 64 |
|---|---|---|---|---|
| aligner | 1,574 | 3,439 | 1,763 | 3,454 |
| frame synchronizer | 263 | 3,374 | 593 | 3,592 |
| PSBd decoder | 815 | 4,063 | 818 | 4,113 |
| descrambler | 2,020 | 5,299 | 2,011 | 5,363 |
| RS decoder control | 1,815 | 5,032 | 1,787 | 5,020 |
| RS syndromes | 1,795 | 5,121 | 1,997 | 4,930 |
| RS key equation | 747 | 2,982 | 715 | 2,359 |
| RS correction | 2,094 | 5,190 | 2,041 | 5,087 |
| delivery | 1,936 | 4,857 | 1,612 | 4,802 |
| statistics | 1,146 | 4,353 | 1,170 | 4,352 |
| grant scheduler | 827 | 4,047 | 705 | 4,062 |
| grant checks | 470 | 1,997 | 398 | 2,225 |
| frame-time table | 943 | 4,324 | 1,304 | 4,480 |
| grant responses | 1,553 | 4,767 | 1,606 | 4,801 |
| burst builder | 1,304 | 4,062 | 1,340 | 4,538 |
| payload buffer | 750 | 3,379 | 698 | 3,317 |
| burst generator | 1,226 | 3,653 | 1,258 | 3,934 |
| transmit output | 967 | 3,834 | 1,041 | 4,276 |
| RS(248,232) encoder | 1,364 | 4,520 | 1,318 | 4,371 |
| time of day | 701 | 3,828 | 701 | 3,763 |
| profile registers | 2,090 | 5,350 | 2,219 | 5,234 |
| registers, line side | 2,194 | 5,388 | 2,151 | 5,278 |
| register port, line side | 2,049 | 5,305 | 2,021 | 5,244 |
| interrupt status | 2,425 | 5,696 | 2,395 | 5,632 |
| registers, APB side | 3,047 | 6,174 | 3,047 | 6,234 |

At W = 32 the least slack with an ideal clock is in the frame synchronizer
(its candidates into the state register, 263 ps in XG-PON) and the grant
checks (398 ps in XGS-PON). The estimate is smallest at XG-PON W = 32,
30 ps, on the grant scheduler's flush into the check unit's burst register.
The synthesis log reports that the same netlists built for speed rather
than area would have about 1,450 ps more at W = 32, and the layouts meet
the clock with about 800 ps at the slow corner.

The subsystem `hbl_onu` (the PHY and the framing sublayer) is synthesized
in the same way (`make synth`, records `build/synth/onu_<build>.result`).
It holds the PHY's macros and six more: three for the bandwidth map's
allocation queue and three for the framer's FIFO of the byte totals that
wait for their burst's outcome. Every build meets the clock by the
estimate, XG-PON at W = 32 by 59 ps (the grant scheduler's flush into the
check unit's burst register) and XGS-PON at W = 32 by 16 ps (the same
flush into the check unit's late flag). Synthesis for speed would have
about 1,800 to 1,900 ps more at W = 32.

| Build | Line clock | Cells | Registers | Area (µm²) | Macros | Worst setup slack | Measured by |
|---|---|---|---|---|---|---|---|
| XG-PON, W = 32 | 311.04 MHz | 212,651 | 45,289 | 36,248 | 12 | +59 ps | `make synth` |
| XG-PON, W = 64 | 155.52 MHz | 246,713 | 48,735 | 41,129 | 13 | +856 ps | `make synth` |
| XGS-PON, W = 32 | 311.04 MHz | 209,899 | 45,245 | 36,010 | 12 | +16 ps | `make synth` |
| XGS-PON, W = 64 | 155.52 MHz | 243,693 | 48,701 | 40,839 | 13 | +1,329 ps | `make synth` |

Against release 1.1 (164,334, 197,000, 162,638 and 195,900 cells; 29,291,
34,001, 29,038 and 33,827 µm²), `hbl_onu` has 47,300 to 49,700 more cells
and 6,960 to 7,130 µm² more area in the four builds, 24 % more at
W = 32 and 21 % more at W = 64 (`make synth`). All of it but the 128 more pair
bits of the bandwidth map's FIFO belongs to XGEM decryption: the AES-128
pipeline, the stage's 12-cycle delay line and the four key slots.

The worst path of each framing sublayer unit in `hbl_onu`, as the slack
at its endpoints with an ideal clock, in ps:

| Unit | XG-PON W = 32 | XG-PON W = 64 | XGS-PON W = 32 | XGS-PON W = 64 |
|---|---|---|---|---|
| frame parser | 1,791 | 4,811 | 1,817 | 5,026 |
| PLOAM receive FIFO | 1,986 | 5,095 | 1,685 | 4,957 |
| XGEM delineation | 934 | 4,027 | 824 | 4,000 |
| XGEM receive | 1,398 | 3,550 | 1,271 | 3,423 |
| XGEM decryption | 1,599 | 5,050 | 1,823 | 5,018 |
| AES-128 core | 659 | 3,790 | 574 | 3,811 |
| key slots | 1,727 | 4,856 | 1,666 | 4,775 |
| bandwidth map | 557 | 3,608 | 418 | 3,699 |
| grant descriptor and delay | 1,806 | 4,813 | 1,853 | 5,120 |
| allocation queue | 515 | 3,844 | 369 | 3,905 |
| upstream framer | 842 | 3,843 | 634 | 3,768 |
| XGEM transmit | 1,089 | 4,107 | 935 | 3,817 |
| PLOAM transmit FIFO and pairs | 960 | 4,162 | 797 | 4,295 |
| framing tables | 1,973 | 5,192 | 1,986 | 5,080 |
| framing counters | 1,600 | 4,883 | 1,653 | 4,917 |
| framing registers, line side | 515 | 3,563 | 617 | 3,637 |
| framing register port, line side | 2,583 | 5,790 | 2,464 | 5,796 |
| framing interrupt status | 2,386 | 5,605 | 2,316 | 5,328 |
| framing registers, APB side | 3,055 | 6,116 | 3,055 | 6,131 |

Each top is laid out whole in each build from one flow configuration
(`syn/pnr/config.mk`, which takes the build) and the top's constraints
(`syn/constraints.sdc`), on ASAP7 with the slow (WC) and fast (BC) corners,
the line clock at 311.04 MHz (W = 32) or 155.52 MHz (W = 64) and the APB
clock at 100 MHz asynchronous to it. Every port has a minimum and a maximum
delay, and a port left without one stops synthesis and layout. The
register-file macros are placed in one column at the left edge of the core
by `syn/pnr/macro_place.tcl`, and the core of `hbl_onu` is taller than wide
so that its 12 or 13 macros fit in that column. Slack and total negative
slack are in ps, after extraction of the routed parasitics, and
`syn/pnr/table.py` prints the tables from the records of `make pnr`.

Both tops were laid out on the RTL of commit c706f4f, which is this
release's RTL.

`hbl_onu`:

| Build | Verdict | Cells | Registers | Macros | Core (µm²) | Utilization | WC setup / TNS | WC hold / TNS | BC setup / TNS | BC hold / TNS | Untimed resets | Router violations | Make target |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| XG-PON W = 32 | PASS | 272,904 | 45,289 | 12 | 201,601 | 20.4 % | 880.7 / 0.0 | 81.6 / 0.0 | 1,962.5 / 0.0 | 20.6 / 0.0 | 0 | 0 | `make pnr PNR_BUILDS=onu_xgpon_w32` |
| XGS-PON W = 32 | PASS | 272,471 | 45,245 | 12 | 200,258 | 20.5 % | 929.1 / 0.0 | 73.5 / 0.0 | 1,873.2 / 0.0 | 20.0 / 0.0 | 0 | 0 | `make pnr PNR_BUILDS=onu_xgspon_w32` |
| XG-PON W = 64 | PASS | 313,715 | 48,735 | 13 | 228,712 | 20.4 % | 3,080.9 / 0.0 | 55.8 / 0.0 | 3,642.1 / 0.0 | 23.3 / 0.0 | 0 | 0 | `make pnr PNR_BUILDS=onu_xgpon_w64` |
| XGS-PON W = 64 | PASS | 311,433 | 48,701 | 13 | 227,082 | 20.4 % | 3,147.5 / 0.0 | 82.0 / 0.0 | 3,616.6 / 0.0 | 21.6 / 0.0 | 0 | 0 | `make pnr PNR_BUILDS=onu_xgspon_w64` |

`hbl_onu_phy`:

| Build | Verdict | Cells | Registers | Macros | Core (µm²) | Utilization | WC setup / TNS | WC hold / TNS | BC setup / TNS | BC hold / TNS | Untimed resets | Router violations | Make target |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| XG-PON W = 32 | PASS | 97,027 | 17,186 | 6 | 55,865 | 28.6 % | 833.7 / 0.0 | 57.2 / 0.0 | 1,604.7 / 0.0 | 17.1 / 0.0 | 0 | 0 | `make pnr PNR_BUILDS=xgpon_w32` |
| XGS-PON W = 32 | PASS | 95,321 | 17,067 | 6 | 54,748 | 28.9 % | 801.7 / 0.0 | 46.9 / 0.0 | 1,572.0 / 0.0 | 15.8 / 0.0 | 0 | 0 | `make pnr PNR_BUILDS=xgspon_w32` |
| XG-PON W = 64 | PASS | 127,697 | 19,009 | 7 | 76,322 | 26.4 % | 3,054.3 / 0.0 | 52.2 / 0.0 | 3,685.4 / 0.0 | 15.4 / 0.0 | 0 | 0 | `make pnr PNR_BUILDS=xgpon_w64` |
| XGS-PON W = 64 | PASS | 126,484 | 18,884 | 7 | 74,837 | 26.6 % | 3,227.0 / 0.0 | 40.1 / 0.0 | 3,642.1 / 0.0 | 14.4 / 0.0 | 0 | 0 | `make pnr PNR_BUILDS=xgspon_w64` |

Every layout of both tops routes every net with no router violation and
meets setup and hold at both corners, and each routed netlist is proved
equal to its RTL, those of `hbl_onu` in 233 s to 281 s and those of
`hbl_onu_phy` in 124 s to 190 s of the check's 1,800 s. `make pnr-gate`
starts each routed netlist from unknown state, checks that every control
output is known after reset, and runs one harness test through it: `irq`
for the PHY and `onu_gate_traffic` for `hbl_onu`, which delivers XGEM
frames of enabled ports downstream, in clear and encrypted with each of
the four key slots, and sends SDUs upstream, checked against the model.
Every routed netlist of both tops passed both records (8 of 8 for each
top). In the gate-level run of `hbl_onu` the netlist drives every port,
and the link monitor taps that the upstream checks read inside the block
come from an RTL copy of `hbl_onu` on the same inputs, as the flat netlist
keeps no hierarchy. The flow pads hold to a margin of 20 ps (40 ps in
`hbl_onu`) on the global route, which leaves at least 14 ps of hold slack
at the fast corner after extraction, on top of the constraints' 20 ps hold
uncertainty.

Recovery and removal are timed at both corners after placement for every
register with an asynchronous set or clear pin (worst removal slack 19.6 ps
at BC in `hbl_onu_phy` and 39.4 ps in `hbl_onu`). The record fails if any
register outside the reset synchronizers lacks one of the four checks, and
the column of untimed resets above counts those registers. The stages of
the synchronizers (10 in `hbl_onu_phy`, 18 in `hbl_onu`) are listed apart,
and their number is checked. The stages that take the raw `rst_line_n` and
`presetn` have neither check, because those resets are asserted
asynchronously and released through the stages themselves. The stages that
take a reset or the clock-stop force from the other clock have the recovery
bound of the clock crossings and no removal check, as removal is not
checked across the clocks. `rx_sd` is timed with the line inputs' budgets
into the first stage of its synchronizer, which samples it on the same edge
as `rx_data`, and meets setup and hold at both corners in every build (at
least 2,110 ps of setup at WC and 96.9 ps of hold at BC). Each clock
crossing (the held request bus of each register handshake and every
synchronizer input) is bounded by a data-path-only maximum delay of one
line period, the held response bus into `prdata` by one APB period, and the
clock-stop force into `tx_en` is a false path, each with its reason in the
constraints. The flow's KLayout step merges the GDS, in which each
register-file macro, which has LEF and Liberty views only, is an empty
cell. No sign-off DRC beyond the router's checks and no LVS are run, as the
flow has none for this PDK.

### XGEM decryption

The decryption checks are described in the test plan's XGEM decryption
section. The figures below come from the `make ci` run of this release's
RTL (the runs at seed 1).

| Result | W = 32 | W = 64 | Measured by |
|---|---|---|---|
| back-to-back minimum encrypted XGEM frames over whole frames with key commits in mid-traffic, every frame decrypted and delivered, each beat exactly 12 cycles in the stage and 22 from the receiver | XG-PON 35,078 frames, XGS-PON 27,573, on all four slots, none lost | the same | `make test ONLY='onu_decrypt_line_rate_%'` |
| frames up to PLI 16,383 with headers up to the end of the payload, IFC up to 8,463 | 29 frames, 405,947 bytes a build | the same | `make test ONLY='onu_decrypt_long_%'` |
| 212 random frames mixing key indices, key types, ports, errored frames, SFC bit 50 set and SFC below 16: every delivered beat, drop, counter and interrupt as the model's | 38 decrypted, 53 in clear, 121 dropped (52 key index 3, 49 key type, 20 slot not valid) | the same | `make test ONLY='onu_decrypt_random_%'` |
| key commits and clears with frames in flight and a commit in the cycle of a first beat | 9,029 to 10,234 frames decrypted, 31 dropped for a cleared slot, four changes with a frame in flight | the same | `make test ONLY='onu_decrypt_keys_%'` |
| every drop cause, with the counters snapshotted in mid-traffic against the frames seen at the port | 90 dropped, 54 delivered, 3 errored, as the port saw them | the same | `make test ONLY='onu_decrypt_drops_%'` |
| every PLI modulo 16, PLI 0, two truncated encrypted frames, unkept bytes zero | 5,049 to 5,118 frames; at XG-PON one truncated frame ends in a beat that keeps no byte | the same | `make test ONLY='onu_decrypt_pli_%'` |
| line and APB resets alone in mid-traffic with packets in the stage, an access in the first cycle after each | passed | passed | `make test ONLY='onu_decrypt_resets_%'` |
| AES-128 core against the FIPS-197 known answer and the cryptography package, a new block and key every cycle, each out after 11 cycles, a reset with the pipeline full | 5,179 blocks over 15,181 cycles | | `make test ONLY='aes128.%'` |
| payloads delivered by `onu_decrypt_random_xgspon_w64`, `onu_decrypt_long_xgspon_w64` and `onu_decrypt_line_rate_xgpon_w32`, decrypted again from the model's ciphertext by the cryptography package's AES-128 counter mode | 35,078 frames (line rate, XG-PON) | 38 frames, 6,854 bytes (random) and 29 frames, 405,947 bytes (long), XGS-PON | `make test ONLY='decrypted_cryptography.%'` |
| every keystream block launched meets exactly the beats of its 16-byte block of the same frame, and every beat, TKEEP and event at the port is a reference stage's, with a stand-in cipher, k-induction of depth 24, also as concurrent assertions in the simulator | proved (XG-PON, range minimum) | proved (XGS-PON) | `make formal` |
| decryption cover points (key index against key type, slots, drop causes, a commit at a first beat, block starts at each width, a truncated frame ending in an empty beat, a line reset with a packet in the stage) | 33 of 33 bins hit in the coverage record of `make ci` | | `make ci` (record `build/cov/coverage.result`) |

A seed sweep of the decryption tests (seeds 2 to 17 at the four builds,
about 400 runs in Verilator and 48 in the simulator at XGS-PON W = 64)
found no fault in the RTL. It found one fault in `onu_decrypt_pli`, whose
check kept a reference into the list of frames sent, and that is mended.

Tests are listed in `dv/tests.list`, one line each, and `make test
ONLY='name.%'` runs a subset. `make synth`, `make mutants`, `make formal`
and `make coverage` can also be run on their own.

### CI time

A run of `.ci/run` of commit 5847cc1, this release's RTL, with eight jobs
on the eight cores of an otherwise idle machine (a clean clone, `CI=true`,
an empty `HOME`, no compiler cache carried over) took 36.0 minutes (2,159
s) and ended with 716 passed and 0 failed. The processor times of its logs
add up to about 17,200 CPU-seconds, nearly twice those of the two-job run
below, as each of eight jobs on these cores runs slower. The 18 records
added in this release (the mode-change tests and the second run of the
frame-time table testbench) take 161 of them. A two-job run of the same
commit pinned to two cores with `taskset`, on the same idle machine, was
started after it and had not ended 84 minutes later, with the harness
builds, the 40 proofs, the 64 coverage runs and 81 of the 574 test records
done, so no two-job figure of this release is given.

A two-job run of `.ci/run` (a clean clone, `CI=true`, an empty `HOME`, no
compiler cache carried over, `JOBS=2`, pinned to two cores with `taskset`)
of commit fa0d82d, release 1.2's RTL, took 77.1 minutes (4,624 s) and
ended with 698 passed and 0 failed. The other six cores ran release 1.2's
coverage over the whole list and `make test-all` for the whole run, so the
figure is an upper bound for an otherwise idle machine, not a measurement
of one. Later commits change the stimulus of `onu_ds_random` and
documents only. No eight-core run of this commit was made. Both job slots
are busy from the first minute to the last, so a run takes half its
processor time. Release 1.1's runs took 61.4 minutes (commit b800430, idle
machine) and 62.8 minutes (commit 6136fc7, loaded as above).

The processor times of that run, read from the `times` line that every
test, harness, proof, lint, elaboration and planted-fault log ends with,
are about 9,300 CPU-seconds:

| Checks | Records | CPU-seconds |
|---|---|---|
| Verilator top-level runs of `hbl_onu` | 186 | 2,281 |
| Verilator top-level runs of `hbl_onu_phy` | 236 | 1,468 |
| Proofs and their simulator records | 40 | 1,257 |
| Harness builds (Verilator and simulator) | 18 | 1,103 |
| Unit testbenches and `line` tests built with coverage, and the coverage harness | 64 | 1,104 |
| Planted faults with their equivalence proofs | 280 | 913 |
| Simulator top-level runs | 72 | 921 |
| Unit testbenches in the simulator | 59 | 59 |
| Model checks, lint and elaboration | 40 | 164 |

That is about 2,300 more than the 7,000 of release 1.1's run of commit
b4afe4d on a quieter machine. The growth comes from the decryption tests,
proofs, coverage runs and planted faults, from the AES pipeline in every
`hbl_onu` run and harness build, and in part from the load. The AES S-box is written
bit-sliced across the bytes of a round, so that Verilator evaluates each
gate once for all of them. That cut the core's generated model from 7.9 MB
to 2.9 MB of C++ and each `hbl_onu` run by 27 % to 33 % (`onu_ds_hec`,
`onu_us_timing`), with the same gates for every byte.

The cuts in place keep every check: the coverage runs leave the
Galois-field counters of the packages uninstrumented, the unit testbenches
alone give the line and branch figures of the PHY, the coverage build of
`hbl_onu` instruments the framing sublayer's files only, harness builds
start longest first, the simulator's runs at W = 32 named under Build and
test are left to `make test-all`, the Python checks build the HEC code on
a field computed in Python, `delivered_reedsolo` reads the codeword dump of
the `ds_uncorrectable` run of the test list, and the harness sources that
name no simulator are compiled once by `dv/top/top.mk` and linked by both
runners: the model sources once for every build at -O2 (`MODEL_OPT`), and
the tests, environments and cover points once per build at -O1
(`HARNESS_OPT`), while the generated model stays at -O2. A testbench's
generated input is made once per goal for each generator and seed, in
`build/vectors`. The Verilator runtime of the harness builds is compiled at
-O3 (`RUNTIME_OPT`), because every assertion queries it for its control
state twice a cycle. The equivalence proofs of the surviving planted faults
run apart from their rows, as the records `build/mutants/proof/ID.proof`,
right after the harness builds, and the decryption proofs come first among
the formal tasks, so that no slow proof forms the tail of the run.
Link-time optimization of the generated model and compiling it at -O1 or
-O3 were measured and cost more than they saved.

## Known issues

- The two-job CI run misses its target of 60 minutes: 77.1 minutes for
  release 1.2's RTL, measured with the other six cores loaded, and for this
  release's RTL a run had not ended after 84 minutes (see CI time), after
  two attempts at the target in release 1.2 (the harness
  compiled once for both runners, and the bit-sliced AES S-box). It needs
  about 2,000 CPU-seconds less. The largest cut left that keeps every check
  in CI at one build of each kind would move the `hbl_onu` Verilator runs
  of kinds run at all four builds to `make test-all` at two of them (about
  1,100 CPU-seconds), which drops builds from CI and was not made. The
  parameter-range harness builds could reuse the compiled sources of the
  shipped build of their width if the harness took the configuration at
  run time (about 40 CPU-seconds).
- `make test-all` and `make coverage` over the whole list were not run on
  this release's RTL. Their rows under measured results are of release
  1.2's RTL (commit fa0d82d), before the mode-change tests, the second run
  of the frame-time table testbench and the four cover points
  `us.mode_change_*` and `tod.mode_change_*` of scope `full`, which were
  hit in the mode-change runs but have not been through a whole-list
  coverage record.
- Removal of the reset synchronizer stages that take a reset or the
  clock-stop force from the other clock is not checked, as no removal check
  is made across the clocks. These are the stages of `u_line_reset_sync`
  and `u_cdc_reset_sync` in each block's APB slave and of the PHY's
  `u_clock_stop_sync`, whose release is resynchronized by the stages
  themselves.
- The layout's make include names the reset synchronizers by instance
  path, so a new reset synchronizer must be added there, or its stages fail
  the record as untimed. The stage count catches a name that matches the
  wrong number of registers, but not a register named there by mistake.
- The exclusions of the line and branch coverage (elaboration-only table
  functions and unreachable default arms) are listed with their reasons in
  `doc/test_plan.rst`. Cover-point bins of scope `full` are checked only by
  `make coverage`, which is not part of CI. Its run of this release, on six
  cores beside a two-job CI run, took 4,597 s, the longest tests 106 s to
  112 s (200-frame decoys, limit 900 s) and 209 s to 398 s (10,000-grant
  tests, limit 1,200 s or 1,800 s).
- The simulator's runs of `onu_us_timing` at W = 32 take 973 s and 1,012 s
  of their 1,200 s limit with eight jobs on eight cores, and reached the
  limit with twelve jobs on eight cores. They run only in `make test-all`.
- The grant scheduler is proved in the four-grant build and in the same
  build with one delay frame. The shipped builds hold 160 grants (32 grants
  for each of five frames) in register-file macros, which are beyond a
  proof within the 300 s limit of a task, and are checked by the same
  properties as assertions in simulation.
- The grant-scheduler proofs are fast only while the task that proves the
  check stage's times per table entry takes no assumption, because the
  solver then takes the 26-bit time sums apart quickly. A change that adds
  one to that task can bring back the time-outs.
- No sign-off DRC beyond the router's own checks and no LVS are run, as the
  flow has none for this PDK. The register-file macros have LEF and Liberty
  views only, so the merged GDS holds an empty cell at each macro. The
  equivalence check of the routed netlists allows any power-up state and,
  with two clocks, checks neither glitches nor the paths that cross
  between them.
- `grant_rsp` is driven through a multiplexer from the burst builder's
  room rather than from a register, because the ISSUED verdict is given at
  the burst handshake. It meets timing in the layout of every build.
- The simulator runs the tests in four states from unknown values; the
  random initial state comes from the Verilator runs only.
- `us_line_errors_*` runs the upstream timing with symbol errors,
  uncorrectable codewords, bursts of random bits and frames discarded for
  their SFC on the downstream line, but its bursts never reach a PSync or
  PSBd and it adds no random bit errors over the whole line, because its
  testbench tracks sync from the PSync alone. Losses of sync under upstream
  traffic are run by the other upstream loss tests.
- The harness samples `tx_en` at line clock edges, so with the line clock
  stopped `us_clock_stop` checks the force through `CDC_STATUS.line_stopped`
  and `tx_en` at every edge after the restart, not the port itself during
  the stop.
- The mutant table's first 30 rows were written to the table before any
  mutant ran, but the first runs of each of those batches started before the
  table was committed. The later rows were committed before they ran, except
  M101 to M103 of the framing sublayer's register block, which were drawn
  and run one after another (M101 and M102 did not build) and committed
  together after M103 was killed, and M100, which was removed as not
  building without a run, because it ties an instance output to zero as
  M99, M101 and M102 do. The draw's stuck-at-zero operator keeps choosing
  such connections. M83, M84 and M87 were first drawn against the test of
  the width at which their line is never built or reached; their test was
  corrected to the other width, where each is killed. Row M69 survives and
  is waived: the count of data words left in a codeword is read only while
  the burst has FEC and is loaded with the FEC flag, so the fault cannot be
  seen, but its equivalence proof did not finish in time. Row M92 survives
  and is waived with its reason in `dv/mutants/waivers.tsv`, which now holds
  the table's limit of two. The equivalence of M32 is proved one
  partition at a time by the SAT solver of Yosys, which takes undefined
  values as free instead of propagating them as the proofs of M49 and M54
  do. M96 (the bandwidth map's descriptor default
  set to ones) is proved equivalent in the same way
  (`dv/mutants/equivalent/M96.eqy`), as every field of the descriptor,
  `start_ref` included, is set before it leaves. M121 (the framer's BIP-32
  sum taking one word more, a word that is always zero) is proved
  equivalent at XGS-PON W = 32 only (`dv/mutants/equivalent/M121.eqy`).
  Seven rows drawn for the framing sublayer's new units did not build,
  most of them an instance output tied to a constant, and each was replaced
  by a new draw of the same class committed before it ran. M42, M94 and
  M107 were retired when their lines went, M45 and M103 follow their lines
  into `hbl_us_grant_check.sv` and `hbl_regs_apb.sv`, and M130 to M151,
  over the units changed in this release, were committed before they ran.
  M131 and M145 did not build (an output tied to zero) and were replaced by
  M152 and M153, each committed before it ran. M153 survived
  `onu_start_ref_xgspon_w64`, which reads no parser counter, and was moved
  to `onu_ds_hec_xgspon_w64`, which kills it. M87 survived
  `xgem_rx_xgspon_w64` once XGS-PON's 8-byte padding stopped reaching its
  line at W = 64, and was moved to `xgem_rx_xgpon_w64`, which kills it. The
  equivalence wrappers of M96 and M121 were changed to the new ports of
  their units, and both are proved again.
- When the line domain enters reset, the APB side ends an access at once
  from an asynchronously asserted flag that drives `pready` and `pslverr`,
  and the APB-side clock-stop force gates `tx_en` with no line clock edge.
  Both crossings are intended and have not been through a CDC or
  reset-domain checker.
- After an APB reset, the first line-domain access waits until the line
  domain has been seen running for nine line cycles. With a line clock
  below about 40 MHz, far below both product clocks, that access can time
  out with PSLVERR.
- The start reference of the grant descriptor follows the reading of the
  upstream framing clauses of ITU-T G.987.3 and G.9807.1 given in
  `doc/interface.rst`. The text of the recommendations was not at hand to
  confirm that StartTime marks the first word after the delimiter.
- The proof that every issued packet has exactly its descriptor's length is
  bounded at depth 15, which reaches only short packets. One step of its
  unbounded form gave no answer within ten minutes and is left out of `make
  formal`. The same property runs as an assertion in the simulator, and
  every packet of the `onu_us_*` tests is compared with the model's at its
  length.
- Decisions of the framing sublayer that the specification states but no
  independent check confirms: the allocation lists leave the bandwidth
  map's queue when their SDU request goes out and wait in the framer's own
  window of eight until their words are built; the upstream outcome
  counters count bursts, with separate counts of the bursts and SDU bytes
  lost per T-CONT;
  the DBRu CRC-8 starts at 0 with no final inversion; idle fill uses frames
  of the largest PLI (16,380 in XG-PON, 16,376 in XGS-PON) while at least
  that PLI and 8 bytes are left.
- The downstream subsystem tests (`onu_ds_*`, `onu_bwmap_max_*`,
  `onu_bwmap_pair_*`, `onu_tables_*`, `onu_resets_*`) set the PHY so that
  it rejects every grant, so their descriptors, drops and counters are
  checked but no burst is issued. The upstream tests take their descriptors, allocation lists
  and drops from the same model, but a drop for a full allocation queue or
  descriptor FIFO while the PHY takes grants is not predicted to the cycle
  and fails the test, so their maps stay clear of both. Table writes in
  mid-traffic are placed where the first structure or header that sees
  them is known, and `onu_tables` does not run at the parameter-range
  minimum, whose two Alloc-ID entries are too few for it. After a loss of
  signal the upstream checks are looser until the resync.
- Through `hbl_onu` the PHY's delivered stream stays inside, so the lock
  tests run there (`onu_lock_offsets_*`, `onu_decoys_*`) check sync, slips,
  counters, events and the PSBd registers through the registers, and the
  dense decoy run checks that no frame counter passes the oracle's, in
  place of the PHY test's check of every delivered beat. In CI they take
  eight random bit offsets a mode and 20 frames of dense decoys at each
  build, to keep CI within its time. Every offset and 200 frames run at
  the PHY's own top in CI, and through `hbl_onu` only by hand (see
  measured results). The throughput target is checked through the framing
  sublayer's acceptance of every frame and the PHY's counters
  (`onu_phy_targets_*`).
- The gate-level test of `hbl_onu` is `onu_gate_traffic` (four frames,
  with XGEM frames in clear and encrypted on each of the four key slots).
  The link monitor taps of a gate-level run come from an RTL copy of
  `hbl_onu` beside the netlist, which the upstream checks read, as the
  flat netlist keeps no hierarchy.
- The framer's FIFO of byte totals waiting for their burst's outcome holds
  Q = `max_allocs` x (`max_eqd_frames` + 2) totals, one list of the
  largest size (384 in the shipped builds). The specification allows up to
  32 issued bursts of up to Q allocations each to wait for their outcomes,
  so in traffic it allows, with bursts of very many allocations, the FIFO
  can fill. The next allocation's close then waits for the oldest burst's
  outcome, and the burst of that allocation can underrun. The bound asked for, no wait in any
  allowed traffic, is not met, because it would take 32 Q totals
  (12,288 in the shipped builds, 96 register-file macros).
- Synthesis estimates `hbl_onu` at W = 32 with 59 ps (XG-PON, the grant
  scheduler's flush into the check unit's burst register) and 16 ps
  (XGS-PON, the same flush into the check unit's late flag), and
  `hbl_onu_phy` at XG-PON W = 32 with 30 ps. The layouts meet the clock
  with more than 800 ps there, and no retiming was made.
- The moved start of a `start_ref` grant is tested against the minimum
  burst spacing to the word, not to the bit.
- The rules of the framing sublayer that differ by PON mode name the
  clauses of ITU-T G.987.3 and G.9807.1 Annex C that state them (see PON
  modes in `doc/interface.rst`), but the full text of those clauses was not
  at hand to check them. Only the 16-byte unit of StartTime and GrantSize
  in XGS-PON was compared, with a public XGS-PON simulation model.
- The counter block of the j-th 16-byte block of an encrypted XGEM payload
  is taken as the initial counter block plus j, the block read as one
  128-bit number, so only the IFC field of its second 64-bit half changes.
  This is the block's reading and was not confirmed from the text of
  ITU-T G.987.3 clause 15 or G.9807.1 clause C.15.4. The other reading adds
  j to the 64-bit half before it is repeated, so that both halves change.
  The model, the RTL and the independent check (the cryptography
  package's counter mode) all follow the block's reading, so none of them
  would tell the two apart.
- The other rules of XGEM decryption are also the block's reading of those
  clauses and were not confirmed from their text. The initial counter block
  is bits 49 to 0 of the SFC (bit 50 left out) followed by the 14-bit IFC
  (`hdr_word` div 4), repeated twice. Byte 0 of a key, counter block or
  keystream block is its most significant byte. Key index 0 marks a frame
  in clear, 1 and 2 select the first and second key of the port's key type,
  and 3 is reserved. Key type 3 acts as none, and a frame of key index 1 or
  2 on a port of key type none is dropped rather than delivered as
  received. The bitwise OR of the key types of several entries for one
  Port-ID, which drops the encrypted frames of a port with both a unicast
  and a broadcast entry, is the block's own rule.
- A truncated encrypted frame whose last beat keeps no byte is reached only
  at XG-PON (`onu_decrypt_pli_xgpon_*`, once a run), where a header can end
  on a codeword boundary. At XGS-PON no test produces one.
- The 8-byte XGEM alignment of XGS-PON is taken from the XGS-PON test
  vectors of a public implementation (the PON tests of intel-ipsec-mb), not
  from the recommendation's text.
- The padding value 0x55, sent in both modes, has the same source. The
  receiver ignores the padding bytes, so only the sent value depends on it.
- The largest PLI of an idle fill frame (16,383 rounded down to the
  alignment) and the single idle frame of PLI 0 that fills the last 8 bytes
  of a budget are the block's reading of the alignment rule.
- In XGS-PON an allocation with a DBRu leaves 4 bytes after its 8-byte
  aligned budget, which the block sends as zeros at the end of the
  allocation. That placement is the block's reading.
- The unit of the Random_delay field of the Serial_Number_ONU message is
  taken as bit periods at 2.48832 Gbit/s in both modes (32 per delay word
  in XG-PON, 8 in XGS-PON) from a public description of the message, and is
  to be confirmed against the recommendation. Software fills the field, so
  only software depends on it.
- The largest serial-number delay that the PHY accepts past the upstream
  frame, 48 µs (3,733 words in XG-PON, 14,930 in XGS-PON), is the block's
  reading of the random-delay range of activation.
- The map limits of G.9807.1 clause C.8.1.1.3 allow a series of
  allocations longer than one upstream frame, but the PHY rejects a burst
  whose length is above the upstream frame length as BAD_FRAME, so such a
  series is never sent.
