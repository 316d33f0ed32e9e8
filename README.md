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
nets), `make formal` (the proofs of the frame synchronizer and the grant
scheduler, and the same properties in the simulator), the coverage record
and `make mutants`, and ends with a line `N passed, N failed`. Verilator
runs every test in `dv/tests.list`. The simulator runs every unit testbench
and the top-level tests named in `dv/tests_sim.list`, one of each kind per
width, because running the whole list in both would double the CI time for
little more checking; `make test-all` runs the whole list in both. Line and
branch coverage slows a Verilator run two to three times, so CI measures it
over a second run of every unit testbench and the tests named in
`dv/tests_coverage.list`; `make coverage` measures it over the whole list.
A test that fails for a known reason is named in `dv/tests_known.list`,
reported as KNOWN and listed under known issues below; the list is empty
now.

`make synth` synthesizes the four builds, and `make pnr` lays out the units
of the XG-PON W = 32 build one by one (`make pnr-gate` runs the synthesized
top from unknown state and through one harness test); neither is part of
CI. The tools, their versions and which one runs each step are described
in `tools/README.rst`.

| Folder | Content |
|---|---|
| `rtl/` | the design, with the file list `rtl/hbl_onu_phy.f` |
| `dv/` | unit testbenches, the C++ reference model and top-level harness, formal proofs, mutants, gate-level benches, test inputs in `dv/tests/cases/` |
| `doc/` | specification, design review and test plan |
| `syn/` | build wrapper, constraints, and the layout configuration and unit constraints in `syn/pnr/` |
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
| planted faults (the 45 live rows of `dv/mutants/mutants.tsv`, deliberate test bugs) | 43 killed, 2 proved equivalent by `dv/mutants/equivalent/M32.eqy` and `M49.eqy` | | `make mutants` |
| frame synchronizer hysteresis, proved by k-induction at the full frame length | proved | proved | `make formal` |
| grant scheduler: queue and response order, room, check edge, issue and LATE bounds, proved by k-induction in the four-grant build | proved (XG-PON) | | `make formal` |
| RTL line and branch coverage over the unit testbenches and the 33 tests of `dv/tests_coverage.list`, both harness widths merged | 99.8 % of line points (835 of 837), 100 % of branch points (780 of 780) | | `make ci` (record `build/cov/coverage.result`) |

Synthesis at the ASAP7 slow corner (RVT cells, the 128x64 1R1W register-file
macro, APB clock 100 MHz asynchronous to the line clock). The slack is the
synthesis estimate after placement and clock tree; no layout has been run.
The macros are the RS delay buffer (1), the payload buffer (1 at W = 32, 2 at
W = 64) and the grant queue (4).

| Build | Line clock | Cells | Registers | Area (µm²) | Macros | Worst setup slack | Measured by |
|---|---|---|---|---|---|---|---|
| XG-PON, W = 32 | 311.04 MHz | 85,857 | 17,197 | 15,055 | 6 | +158 ps | `make synth` |
| XG-PON, W = 64 | 155.52 MHz | 113,837 | 19,025 | 19,048 | 7 | +1,234 ps | `make synth` |
| XGS-PON, W = 32 | 311.04 MHz | 83,234 | 17,092 | 14,783 | 6 | +212 ps | `make synth` |
| XGS-PON, W = 64 | 155.52 MHz | 111,109 | 18,914 | 18,676 | 7 | +1,026 ps | `make synth` |

The worst path of each unit, as the slack at its endpoints with an ideal
clock (`make synth`, file `build/synth/<build>/units.txt`), in ps:

| Unit | XG-PON W = 32 | XG-PON W = 64 | XGS-PON W = 32 | XGS-PON W = 64 |
|---|---|---|---|---|
| aligner | 1,755 | 3,506 | 1,771 | 3,488 |
| frame synchronizer | 459 | 3,458 | 503 | 3,541 |
| PSBd decoder | 869 | 4,046 | 831 | 4,070 |
| descrambler | 2,030 | 5,233 | 2,046 | 5,324 |
| RS decoder control | 1,780 | 4,977 | 1,802 | 5,019 |
| RS syndromes | 1,870 | 5,080 | 1,948 | 5,052 |
| RS key equation | 1,392 | 2,691 | 870 | 2,934 |
| RS correction | 1,912 | 5,141 | 1,781 | 5,149 |
| delivery | 2,027 | 4,774 | 2,049 | 4,801 |
| statistics | 1,177 | 4,352 | 1,144 | 4,354 |
| grant scheduler | 510 | 2,214 | 459 | 2,117 |
| frame-time table | 1,072 | 4,355 | 1,286 | 4,478 |
| grant responses | 1,584 | 4,791 | 1,573 | 4,801 |
| burst builder | 1,245 | 4,139 | 1,349 | 4,543 |
| payload buffer | 743 | 3,452 | 692 | 3,383 |
| burst generator | 1,185 | 3,669 | 1,224 | 3,930 |
| transmit output | 765 | 3,584 | 1,094 | 4,362 |
| RS(248,232) encoder | 1,358 | 4,646 | 1,337 | 4,205 |
| time of day | 440 | 3,731 | 534 | 3,746 |
| profile registers | 1,995 | 5,154 | 2,054 | 5,202 |
| registers, line side | 1,957 | 5,259 | 1,765 | 5,240 |
| registers, APB side | 6,130 | 6,088 | 6,160 | 6,139 |

At W = 32 the worst path of the whole design, by the layout estimate, runs
inside the grant scheduler, from its check stage to the burst descriptor.
The time of day, the scheduler and the builder were pipelined inside the
latencies the specification leaves free, so that no unit has less than
about 440 ps with an ideal clock at W = 32. The synthesis log reports that
the same netlists built for speed rather than area would have about
1,450 ps more at W = 32.

The units of the XG-PON W = 32 build (311.04 MHz, 3,215 ps) are laid out
one by one from one flow configuration (`syn/pnr/config.mk`) and one unit
constraint file (`syn/pnr/unit.sdc`), with the port budgets of the top's
constraints, because the whole design exceeds 80,000 cells. Every net is
routed with no router violation, setup and hold are met at both corners,
and each routed netlist is proved equal to its RTL (`make pnr`, slack in
ps, measured at commit 445c0aa before the timing work above):

| Unit | Cells | Macros | Area (µm²) | Slow setup | Slow hold | Fast setup | Fast hold |
|---|---|---|---|---|---|---|---|
| time of day | 5,447 | 0 | 818 | 217 | 41 | 1,334 | 13 |
| grant scheduler | 13,365 | 4 | 3,032 | 949 | 39 | 1,290 | 12 |
| burst builder | 28,912 | 1 | 4,503 | 768 | 32 | 1,394 | 8 |
| frame synchronizer | 1,620 | 0 | 216 | 987 | 42 | 1,554 | 8 |
| aligner | 6,410 | 0 | 932 | 2,047 | 38 | 2,216 | 7 |
| PSBd decoder | 3,798 | 0 | 564 | 1,541 | 36 | 2,178 | 5 |
| registers | 12,255 | 0 | 1,569 | 1,978 | 45 | 2,159 | 10 |
| RS decoder | 25,339 | 1 | 3,663 | 2,067 | 39 | 2,208 | 7 |

The same eight units, laid out again from the working tree with the
timing work in progress, all passed as well (time of day 6,542 cells,
+328 ps slow setup). `make pnr-gate` ran the whole XG-PON W = 32 netlist
from unknown state with every control output known after reset, and
through the harness test `irq`.

Tests are listed in `dv/tests.list`, one line each, and `make test
ONLY='name.%'` runs a subset. `make synth`, `make mutants`, `make formal`
and `make coverage` can also be run on their own.

`.ci/run` on a clean clone with an empty HOME, at commit e41ee3b, ended
with 332 passed and 0 failed in 21 minutes on eight cores. A two-job run (`JOBS=2`, pinned to two cores) of
commit 436c55d took 53 minutes and ended with 325 passed and 1 failed, the
mutant M49, which has since been proved equivalent; the proofs added after
that commit take about five minutes of one core. Six cores ran that commit
in 24 minutes.

## Known issues

- Coverage in CI is measured over the unit testbenches and the 33 tests of
  `dv/tests_coverage.list`, not over every Verilator run, because the option
  makes a run two to three times slower. `make coverage` measures the whole
  list; it has not been run to the end on the current design. The
  exclusions (elaboration-only table functions and unreachable default
  arms) are listed with their reasons in `doc/test_plan.rst`.
- The grant scheduler is proved in the four-grant build only. The shipped
  builds hold 160 to 320 grants in register-file macros, which are beyond a
  proof within the 300 s limit of a task, and are checked by the same
  properties as assertions in simulation.
- Layout is run unit by unit on the XG-PON W = 32 build only, with port
  budgets taken from the top's constraints rather than from the
  neighbouring units, and the table above predates the timing work; the
  run on the working tree during that work passed too, but the final RTL
  has not been laid out. No GDS merge or sign-off DRC is run. The fast-corner
  hold margin is thin (5 ps in the PSBd decoder). The equivalence check of
  the routed units allows any power-up state and leaves the register
  block's clock crossings unchecked.
- `grant_rsp` is driven through a multiplexer from the burst builder's
  room rather than from a register, because the ISSUED verdict is given at
  the burst handshake. It meets timing within the port budget of the
  constraints.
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
  table was committed. The later rows were committed before they ran.
- When the line domain enters reset, the APB side ends an access at once
  from an asynchronously asserted flag that drives `pready` and `pslverr`,
  and the APB-side clock-stop force gates `tx_en` with no line clock edge.
  Both crossings are intended and have not been through a CDC or
  reset-domain checker.
- After an APB reset, the first line-domain access waits until the line
  domain has been seen running for nine line cycles. With a line clock
  below about 40 MHz, far below both product clocks, that access can time
  out with PSLVERR.
