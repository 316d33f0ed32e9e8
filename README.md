# Hamble-ONU

Hamble-ONU is the PHY adaptation layer of a 10-gigabit PON ONU in
SystemVerilog, for XG-PON and XGS-PON at a datapath width of 32 or 64 bits.
Downstream it locks to the 9.95328 Gb/s frame, decodes the PSBd,
descrambles, corrects all 627 RS(248,216) codewords of every frame at line
rate and delivers the XGTC frame on an AXI4-Stream master. Upstream it times
each granted burst from the arrival of its downstream frame and builds it
bit exactly with preamble, delimiter, RS(248,232) parity and scrambling. A
time-of-day unit keeps the local time, drives a 1PPS output and timestamps
the PSBd of a programmed superframe. An APB4 register block configures and
observes it all.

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

## Features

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
  clock stops.

The ports and registers are specified in `doc/interface.rst`, and
`sw/hbl_onu_phy_regs.h` gives the register map for C. The design review
findings are kept in `doc/design_review.rst` and the test plan in
`doc/test_plan.rst`.

## Build and test

The test command is

```
make ci
```

It runs `make lint` (Verilator and slang on each of the four builds and
the two parameter-range configurations), `make test` (unit testbenches,
top-level tests and model checks), `make elab` (synthesis read of each
configuration, checking for latches, loops and undriven or multiply driven
nets), `make formal` (the frame synchronizer's proofs) and `make mutants`,
and ends with a line `N passed, N failed`. Verilator runs every test in
`dv/tests.list`. The simulator runs every unit testbench and the top-level
tests named in `dv/tests_sim.list`, one of each kind per width, because
running the whole list in both would double the CI time for little more
checking; `make test-all` runs the whole list in both. The proprietary
tools, their versions and which one runs each step are described in
`tools/README.rst`.

| Folder | Content |
|---|---|
| `rtl/` | the design, with the file list `rtl/hbl_onu_phy.f` |
| `dv/` | unit testbenches, the C++ reference model and top-level harness, test inputs in `dv/tests/cases/` |
| `doc/` | specification, design review and test plan |
| `syn/` | build wrapper and constraints |
| `sw/` | register header |
| `tools/` | tool-specific make include and scripts |

## Measured results

| Result | W = 32 | W = 64 | Measured by |
|---|---|---|---|
| RS decode latency, the same for every codeword (limit 3P) | 163 cycles (limit 186) | 85 cycles (limit 93) | `make test ONLY='rs_%'` |
| 20 frames with 16 symbol errors in every codeword, delivered bit-identical to the model | passed, both builds | passed, both builds | `make test ONLY='ds_throughput_%'` |
| sync at the second PSync from every bit offset, internal and bit-slip mode | passed, both builds | passed, both builds | `make test ONLY='ds_lock_offsets_%'` |
| three decoys per frame, sync at the second true PSync | passed, both builds | passed, both builds | `make test ONLY='ds_decoys_x%'` |
| 200 frames with four to eight decoys per frame, no false lock | passed (XG-PON) | passed (XGS-PON) | `make test ONLY='ds_decoys_dense%'` |
| signal loss at every word of a codeword, TLAST and truncated on the last complete codeword | passed, both builds | passed, both builds | `make test ONLY='ds_truncation%'` |
| 10,000 random grants per build, first preamble bit and both `tx_en` edges on the bit the model predicts | exact for every burst: XG-PON 8,333 of 8,333, XGS-PON 8,819 of 8,819 | exact for every burst: XG-PON 8,396 of 8,396, XGS-PON 8,818 of 8,818 | `make test ONLY='us_random_%'` |
| PSBd timestamp equal to the model to the bit, internal and bit-slip mode | passed, both builds, six captures a run | passed, both builds, six captures a run | `make test ONLY='tod_capture_%'` |
| planted faults (the 45 live rows of `dv/mutants/mutants.tsv`) | 44 killed, 1 proved equivalent by `dv/mutants/equivalent/M32.eqy` | | `make mutants` |
| frame synchronizer hysteresis, proved by k-induction at the full frame length | proved | proved | `make formal` |
| RTL line and branch coverage over the 87 Verilator runs of the downstream path, both widths merged, measured before the upstream and time-of-day units joined | 95.9 % of lines, 99.2 % of branches | | `make coverage` |

Synthesis at the ASAP7 slow corner (RVT cells, the 128x64 1R1W register-file
macro, APB clock 100 MHz asynchronous to the line clock). The slack is the
synthesis estimate after placement and clock tree; no layout has been run.
The macros are the RS delay buffer (1), the payload buffer (1 at W = 32, 2 at
W = 64) and the grant queue (4).

| Build | Line clock | Cells | Registers | Area (µm²) | Macros | Worst setup slack | Measured by |
|---|---|---|---|---|---|---|---|
| XG-PON, W = 32 | 311.04 MHz | 86,110 | 16,799 | 14,987 | 6 | +160 ps | `make synth` |
| XG-PON, W = 64 | 155.52 MHz | 113,848 | 18,607 | 18,952 | 7 | +690 ps | `make synth` |
| XGS-PON, W = 32 | 311.04 MHz | 82,484 | 16,709 | 14,546 | 6 | +126 ps | `make synth` |
| XGS-PON, W = 64 | 155.52 MHz | 109,402 | 18,511 | 18,418 | 7 | +781 ps | `make synth` |

The worst path of each unit, as the slack at its endpoints with an ideal
clock (`make synth`, file `build/synth/<build>/units.txt`), in ps:

| Unit | XG-PON W = 32 | XG-PON W = 64 | XGS-PON W = 32 | XGS-PON W = 64 |
|---|---|---|---|---|
| aligner | 1,733 | 3,477 | 1,741 | 3,432 |
| frame synchronizer | 584 | 3,311 | 354 | 3,499 |
| PSBd decoder | 880 | 4,078 | 877 | 4,122 |
| descrambler | 2,027 | 5,237 | 2,254 | 5,318 |
| RS decoder control | 1,822 | 4,881 | 1,776 | 5,044 |
| RS syndromes | 2,005 | 4,793 | 1,994 | 5,039 |
| RS key equation | 1,162 | 2,754 | 1,016 | 2,520 |
| RS correction | 1,673 | 5,151 | 1,697 | 5,192 |
| delivery | 1,947 | 4,801 | 1,734 | 4,866 |
| statistics | 1,148 | 4,352 | 1,146 | 4,355 |
| grant scheduler | 151 | 2,590 | 328 | 2,639 |
| frame-time table | 1,120 | 4,371 | 1,296 | 4,493 |
| grant responses | 1,345 | 4,360 | 1,339 | 4,208 |
| burst builder | 201 | 2,728 | 1,349 | 4,474 |
| payload buffer | 921 | 3,472 | 784 | 3,255 |
| burst generator | 318 | 3,680 | 553 | 3,841 |
| transmit output | 228 | 2,828 | 710 | 3,780 |
| RS(248,232) encoder | 1,349 | 4,604 | 1,426 | 4,242 |
| time of day | 20 | 766 | 48 | 794 |
| profile registers | 1,989 | 5,134 | 2,049 | 5,107 |
| registers, line side | 2,037 | 5,245 | 1,847 | 5,192 |
| registers, APB side | 6,043 | 6,067 | 6,055 | 6,067 |

The worst path of the whole design now lies in the time-of-day unit at
every build: the superframe compare at W = 32 and the last stage of the
arrival time at W = 64. The synthesis log reports that the same netlists
built for speed rather than area would have about 1,000 ps more at W = 32.
Between 325 and 524 nets per build exceed the slew limit, the reset nets
worst among them, which stay unbuffered until placement.

Tests are listed in `dv/tests.list`, one line each, and `make test
ONLY='name.%'` runs a subset. `.ci/run` on a clean clone with an empty
HOME, at commit 5ad19c8 (later commits change only this README), ended with
343 passed and 0 failed in 22 minutes on eight cores, two of which were
busy with another run, with 7,452 job-seconds of tests and 1,104 of mutant
runs. `make synth` and `make mutants` can also be run on
their own.

## Known issues

- Line and branch coverage was last measured before the upstream and
  time-of-day units joined (figure above), and `make coverage` is not part of
  CI: a coverage build repeats every Verilator run. The exclusions that the
  last measurement found needed (elaboration-only table functions, the
  unreachable default of the clock-crossing state machine) are not yet
  written.
- `make formal` proves the frame synchronizer only. The grant queue's
  ordering and bounded issue are checked by assertions in simulation, and the
  scheduler's one-expression forms of them are not yet run in a proof.
- No layout has been run (`make pnr` does not exist yet), so the timing
  figures above are synthesis estimates, hold time is not checked, and the
  slew violations on the reset nets wait for buffering at placement.
- The simulator runs the tests in four states from unknown values; the
  random initial state comes from the Verilator runs only.
- The frame arrival in compatibility mode uses the slip count modulo W, as a
  deserializer whose delay depends on that count alone gives. The
  testbench's deserializer drops a bit for each slip, so the upstream timing
  and the timestamp would be a whole word off after W or more slips since
  the line reset; the tests stay below that.
- The harness samples `tx_en` at line clock edges, so with the line clock
  stopped `us_clock_stop` checks the force through `CDC_STATUS.line_stopped`
  and `tx_en` at every edge after the restart, not the port itself during
  the stop.
- The mutant table's first 30 rows were written to the table before any
  mutant ran, but the first runs of each of those batches started before the
  table was committed. The 15 rows drawn for the upstream and time-of-day
  units were committed before they ran.
- When the line domain enters reset, the APB side ends an access at once
  from an asynchronously asserted flag that drives `pready` and `pslverr`,
  and the APB-side clock-stop force gates `tx_en` with no line clock edge.
  Both crossings are intended and have not been through a CDC or
  reset-domain checker.
- After an APB reset, the first line-domain access waits until the line
  domain has been seen running for nine line cycles. With a line clock
  below about 40 MHz, far below both product clocks, that access can time
  out with PSLVERR.
- CI time with two jobs is not measured to the end. A two-job run of commit
  fb63b57, pinned to two cores, had 232 of about 330 test results after 70
  minutes, before the mutants started, and was stopped there. The cuts that
  followed (shorter simulator runs of the long tests, two simulator
  harnesses instead of four, a compile cache for the mutant builds) remove
  about a fifth of the job time. From the pace of that run, a two-job run
  of 5ad19c8 is estimated at 90 to 100 minutes, above the 75-minute aim
  and close to the 120-minute limit of the CI. The long downstream targets
  (lock from every offset, 200 frames of decoys), the simulator subset and
  the mutant builds are most of it.
