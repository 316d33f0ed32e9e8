# Hamble-ONU

Hamble-ONU is the PHY adaptation layer of a 10-gigabit PON ONU in
SystemVerilog, for XG-PON and XGS-PON at a datapath width of 32 or 64 bits.
Downstream it locks to the 9.95328 Gb/s frame, decodes the PSBd,
descrambles, corrects all 627 RS(248,216) codewords of every frame at line
rate and delivers the XGTC frame on an AXI4-Stream master. An APB4 register
block configures and observes it. The upstream burst path and the
time-of-day unit are planned and their ports exist, but they are not built
yet (see Known issues).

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
- APB4 registers behind a handshake clock crossing, with sticky interrupts,
  PSLVERR while the line domain is in reset, and a time-out when the line
  clock stops.

The ports and registers are specified in `doc/interface.rst`, and
`sw/hbl_onu_phy_regs.h` gives the register map for C. The design review
findings are kept in `doc/design_review.rst`.

## Build and test

The test command is

```
make ci
```

It runs `make lint` (Verilator and slang on each build), `make test`
(unit testbenches, top-level tests and model self-checks, under Verilator
and the simulator) and `make elab` (synthesis read of each build, checking
for latches, loops and undriven or multiply driven nets), and ends with a
line `N passed, N failed`. The proprietary tools, their versions and which
one runs each step are described in `tools/README.rst`.

| Folder | Content |
|---|---|
| `rtl/` | the design, with the file list `rtl/hbl_onu_phy.f` |
| `dv/` | unit testbenches, the C++ reference model and top-level harness, test inputs in `dv/tests/cases/` |
| `doc/` | specification and design review |
| `syn/` | build wrappers and constraints |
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
| planted faults killed by their tests | 30 of 30 | | `make mutants` |
| RTL line and branch coverage over the 87 Verilator runs, both widths merged | 95.9 % of lines, 99.2 % of branches | | `make coverage` |

Synthesis at the ASAP7 slow corner (RVT cells, the 128x64 1R1W register-file
macro, APB clock 100 MHz asynchronous to the line clock). The slack is the
synthesis estimate after placement and clock tree; no layout has been run.

| Build | Line clock | Cells | Registers | Area (µm²) | Macros | Worst setup slack | Measured by |
|---|---|---|---|---|---|---|---|
| XGS-PON, W = 32 | 311.04 MHz | 40,463 | 6,547 | 6,235 | 1 | +690 ps | `make synth` |
| XGS-PON, W = 64 | 155.52 MHz | 65,414 | 8,047 | 9,450 | 1 | +1,293 ps | `make synth` |

The worst path of each unit, as the slack at its endpoints with an ideal
clock (`make synth`, file `build/synth/<build>/units.txt`):

| Unit | W = 32 (ps) | W = 64 (ps) |
|---|---|---|
| aligner | 1,868 | 3,586 |
| frame synchronizer | 1,354 | 3,559 |
| PSBd decoder | 836 | 4,100 |
| descrambler | 2,058 | 5,257 |
| RS decoder control | 1,916 | 5,033 |
| RS syndromes | 2,030 | 4,984 |
| RS key equation | 1,289 | 2,456 |
| RS correction | 2,112 | 5,210 |
| delivery | 1,751 | 4,804 |
| statistics | 1,172 | 4,380 |
| registers, line side | 2,213 | 5,432 |
| registers, APB side | 6,264 | 6,180 |

The worst path of the whole design after the layout estimate lies in the RS
key-equation solver at both widths.

Tests are listed in `dv/tests.list`, one line each, and `make test
ONLY='name.%'` runs a subset. Every unit testbench and top-level test runs
under both Verilator and the simulator. `make ci` took 27 minutes on 8
cores from a clean clone. `make synth` and `make mutants` can also be run
on their own; `make mutants` is part of `make ci`.

## Known issues

- The upstream grant scheduler, burst builder and RS(248,232) encoder are
  not built. `tx_data`, `tx_en`, `grant_req_ready`, `grant_rsp_valid` and
  `s_axis_tready` are held at 0, and the burst-timing target is not
  measured. The rules taken from the design review for these units are in
  the specification, and their tests are listed in `doc/test_plan.rst`.
- The time-of-day unit is not built. `pps`, `tod_sec` and `tod_ns` are held
  at 0, and the timestamp target is not measured.
- Coverage is measured by `make coverage` but is not part of CI yet, and
  has no exclusions. The lines not covered are the unreachable default of
  the clock-crossing state machine and table-building functions that run
  only at elaboration. Outside those functions, the one branch not covered
  is the saturation of the bit-error count. The flop and multi-bank forms of `hbl_ram_1r1w`
  are not elaborated by any test. Formal proofs are not written yet. Both
  join CI once every unit runs at the top level.
- No layout has been run (`make pnr` does not exist yet), so the timing
  figures above are synthesis estimates and hold time is not checked.
- The simulator runs the tests in four states from unknown values; the
  random initial state comes from the Verilator runs only.
- The mutant table's rows were written to the table before any mutant ran,
  but the first runs of each batch started before the table was committed.
- When the line domain enters reset, the APB side ends an access at once
  from an asynchronously asserted flag that drives `pready` and `pslverr`.
  This reset-domain crossing is intended and has not been through a CDC
  or reset-domain checker.
- After an APB reset, the first line-domain access waits until the line
  domain has been seen running for nine line cycles. With a line clock
  below about 40 MHz, far below both product clocks, that access can time
  out with PSLVERR.
- The reference model takes the synchronizer settings when each candidate
  is created, while the specification holds the mode and match distance
  from the end of hunt. The two differ only when `SYNC_CTRL` is written
  during pre-sync, or written during sync and followed by a relock without
  a hunt word; no test writes it at those times.
