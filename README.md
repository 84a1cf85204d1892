# Inowroclaw-RXD

Inowroclaw-RXD is a radiation-tolerant global RX anomaly flagger for a
1,024-pixel, 256-band pushbroom hyperspectral imager at 3,000 lines per
second. It bins each line into 64 detection bands, scores every pixel with
d = |W(x - mu)|², flags pixels above a run-time threshold, keeps block
statistics for a sliding window, refreshes W and mu on board once per block
with a fixed-schedule Cholesky factorization, and writes records and line
summaries into a memory ring. Records leave the core at a cycle fixed by
build parameters and the pixel index. Every SRAM carries a Hsiao SECDED
code. Configuration, sequencer state, the write steering of every SRAM but
the factorization engine's work RAM, and the control of the record path are
triplicated. In the segmented mode the swath is split across track into
segments with statistics, runs and coefficients of their own.

This is release 1.1: release 1.0 with the segmented statistics, the last
plain registers of wide effect triplicated and 90 ps of timing margin in
synthesis (Changelog, 1.1). The matched-filter mode is being built on top
of it and is not yet part of the block (Changelog, Unreleased).

## Block diagram

```
 sensor AXI4-Stream ──> ingest ──> transposer ──> score engine ──> record former ──> record tap
 time tag ───────────>  (row        (2 banks)     (LANES lanes)        │  include      │
                        accumulator,                  ^                v               v
                        band map, mask)               │        scatter accumulator  event writer ──> AXI4 ring
                                                 coefficient           │            (SECDED FIFO)
                                                 banks (W, mu)         v
                                                      ^          statistics ring
                                                      │          (WINDOW_BLOCKS + 2 entries)
                                                 factorization <──────┘
                                                 engine (work RAM)
 AXI4-Lite ──> register file (TMR) ── host upload ──> coefficient banks
               sequencer (TMR)        error log ──> o_irq
```

## Features

* AXI4-Stream sensor input, 64 bits (four 16-bit samples), never stalled
  after the reset table sweep.
* Run-time band map (bins of 1 to 4 input bands) and bad-column mask, each
  with an active and a shadow copy, checked commits and a background copy.
  A commit takes effect at the first line whose first beat comes at least
  3 cycles (mask) or DET_BANDS + 5 cycles (band map, 69 in the default
  build) after the CMD write is accepted.
* Score engine of LANES lanes with four 25 x 25 four-stage multipliers each,
  bit-exact block floating point as the specification defines it.
* Record tap and AXI4 event writer with a SECDED FIFO, 16-beat bursts, up to
  four bursts in flight, and a ring that never overwrites unread records.
* Block statistics (count, band sums, outer-product triangle) in 48-bit
  integers over a ring of WINDOW_BLOCKS + 2 entries, never kept as a running
  sum.
* Factorization engine: n S - s s^T exact in 72 bits, one shared exponent,
  diagonal loading, Cholesky by columns with seed-table and Newton
  reciprocal square roots, triangular inversion and normalization, on one
  shared 36 x 36 multiplier and a SECDED work RAM, in a fixed schedule that
  ends within FACTOR_CYCLES. A low window count restarts the statistics, and
  a failed run keeps the previous W and marks records stale.
* A counter for every run outcome (good, low count, pivot, range, abort,
  discard, stop in step 5, abandon) and the last outcome with its discard
  cause in FACT_STATUS.
* Ping-pong coefficient banks, swapped at the first line of a block, with a
  host upload (host-loaded mode).
* Scrub-on-read write-back, a background sweep of the ring, the coefficient
  banks and the tables, per-memory error counters and a 16-entry error log.
  A swept memory reports a bad word once until its owner rewrites it, and
  holds up to four such words at once.
* The registers that steer writes into the tables, the statistics ring, the
  scatter accumulator and the coefficient banks, and the read and
  write-back control of every SECDED RAM wrapper, are triplicated, so that
  an upset can neither put a valid codeword at a wrong address nor an older
  word over a newer one. The scatter's block counts, the factorization
  engine's window count and MIN_COUNT copy, and the register port's
  channel state (states, address, data and strobes taken, unit access)
  are triplicated as well, so that no single upset can restart the
  statistics or make or repeat a register write. The control of the record FIFO and of the event
  writer (pointers, counts, flags, burst tables and AXI handshakes) is
  triplicated too, so that an upset cannot lose, repeat or reorder a record.
* Segmented statistics (below): up to 8 segments of contiguous pixel slots,
  each with its own window, runs, W, mu and bank swaps, selected at run time
  by CTRL.SEGMENTED. With the bit clear the block is the global detector.
* AXI4-Lite register file, C header in `sw/ino_rxd_regs.h`.

The matched-filter mode (Inowroclaw-RXD Specification, sections 10.9 and 12)
is being built and is not part of the block yet. Its units carry a build
parameter TARGETS that the top level does not have, so every build is the
block of release 1.1. Each unit is tested alone at TARGETS 0, 1, 4 and 8
(known issue 12).

## Record timing

The record of pixel p of a line leaves the core on the record tap at

    T_rec(p) = REC_BASE + SLOT_CYCLES x floor(p / LANES) + (p mod LANES)

cycles after the cycle of the line's last beat, and the line summary at
T_SUM = REC_BASE + SLOT_CYCLES x (ceil(PIXELS / LANES) - 1) + LANES + 2.
Both depend on build parameters only. Data, reconfiguration, corrections,
scrubs and the event writer never move them. The registers SLOT_CYCLES,
REC_BASE and LINE_MIN read back the values of the build.

| Build (PIXELS / IN_BANDS / DET_BANDS / LANES) | SLOT_CYCLES | REC_BASE | LINE_MIN |
|---|---|---|---|
| default (1024 / 256 / 64 / 4) | 542 | 1,646 | 140,401 |
| small (16 / 16 / 8 / 4) | 18 | 73 | 4,842 |
| odd (20 / 13 / 12 / 3) | 34 | 117 | 5,920 |
| min (16 / 8 / 8 / 1) | 18 | 73 | 4,842 |
| max (2048 / 256 / 64 / 8) | 542 | 1,646 | 140,405 |

## Segmented statistics

The build parameter SEGMENTS (1 to 8, default 4) sets the memories, and
CTRL.SEGMENTED selects the mode at run time. While the bit is clear one
segment covers the swath and the block gives the records, summaries, register
reads and cycles of the global detector. While it is set, each of the
SEGMENTS segments keeps its own block statistics in its own region of every
ring entry, its own window and fill count, its own factorization run in a run
slot of its line, and its own W and mu in two bank RAMs of its own, so a
swap, failure, restart or upload in one segment never moves another. Every
pixel is scored with its own segment's coefficients. A change of the bit
takes effect at the first line that meets the lead of CMD.STATS_RESTART and
restarts every segment (Inowroclaw-RXD Specification, section 11).

The elaboration stops on a build that breaks SEGMENTS <= ceil(PIXELS /
LANES) or SEGMENTS <= BLOCK_LINES x RUNS_PER_LINE, where RUNS_PER_LINE =
floor(LINE_MIN / FACTOR_CYCLES) is 1 at the default build. Segments are cut
on slot boundaries, the first ones one slot longer when SEGMENTS does not
divide the slot count.

The registers below are added (Inowroclaw-RXD Interface Specification,
section 4).

| Register | Offset | Content |
|---|---|---|
| BUILD2 | 0x0018 | SEGMENTS and RUNS_PER_LINE |
| CTRL.SEGMENTED | 0x0020 bit 2 | mode select, reset 0 |
| STATUS.SEGMENTED | 0x0028 bit 15 | mode in force |
| FACT_STATUS.SEGMENT | 0x00BC bits 10:8 | segment of the last run outcome |
| UPLOAD_SEG | 0x0404 | segment of the next host upload, refused with SLVERR while an upload is open |
| SEG_STATUS_g | 0x0500 + 4g | valid, host, stale, pending, active bank, filled, live blocks and last outcome of segment g |
| Ring diagnostic window | 0x2000 | DIAG_SEL reaches every word of every region, dead flags at 0x2180, per-segment counts at 0x2400 |

The memories that change with the segments at the default build are listed
below, with their check bits.

| Memory | SEGMENTS 1 | SEGMENTS 4 (default) |
|---|---|---|
| Ring entries | 10 x 536 x 201 bits | 10 x 2,144 x 201 bits (4.31 Mbit) |
| W RAMs | 2 x 520 x 104 bits | 8 x 520 x 104 bits |
| mu RAMs | 2 x 64 x 39 bits | 8 x 64 x 39 bits |

## Documents

* `doc/specification.rst`: design, schedule, formats, memories, errors.
* `doc/interface.rst`: ports, records, registers, ring protocol, concurrent
  requests.
* `doc/design_review.rst`: review findings and the tests that cover them.
* `doc/test_plan.rst`: builds, features, cover points and engine cases.
* `tools/README.rst`: tool versions and which tool runs each step.
* `CHANGELOG.md`: changes by release.

## Test command

```
make ci
```

`make ci` runs `lint` (Verilator and slang on every shipped build), `elab`
(the synthesis tool's elaboration check, which fails on any latch, loop,
undriven or multiply driven net and on any warning), `test` (model
self-checks, unit regressions and top-level regressions), `formal`,
`synth-check` (synthesis and static timing of the default build), `gl`
(gate-level runs of the synthesized small build), the coverage runs and
`mutants`. `.ci/run` installs the pinned Python packages into a virtual
environment in `build/` (`build/venv-3.13` for Python 3.13), made from the
first `python3` in PATH, and runs it with that environment first in PATH.
Given make goals, as in `.ci/run test-model`, it runs those instead. Tools
and their commands are kept in `tools/`, whose README gives their versions
and which tool runs each step.

Everything runs in one make on NPROC job slots (8 by default on 8 cores).
Each top-level test, coverage run, engine job, proof and mutant row is a
target of its own, so that no part waits for another to end, and the
longest jobs start first (the default build's test and the three longest
mutant rows, then each list longest first). The suites are judged at the
end by their summaries, and `make ci` fails when any target fails.
`make mutants` alone still runs every row on NPROC slots. Six proofs of
over a quarter of an hour, six top-level builds of over five minutes, and
the upset, double-bit, reset and backpressure tests of the range builds
range_bl16 and range_wb8, whose window fills stay in CI, are left out of CI
and run under `make formal-long` and `make test-top-extra` (targets outside
CI, below).

CI runs a top-level test only once. A test that a coverage run also runs,
on a build with the same parameters, runs only under coverage, where the
same concurrent assertions are on and a failure fails the coverage target.
The builds concerned are listed in `dv/tests.mk` (`TOP_COVERED_PAIRS`).
Before any test starts, `run_top.sh -c` checks that each pair has equal
parameters, and a job whose build differs from its coverage run fails, so
that a later edit cannot skip a test silently. The summary of `run_top.sh`
counts such a test as run under coverage, from the coverage run's status,
never as passed. `make test-top` runs every test on the simulator. The
statistics unit tests likewise leave to coverage each scatter, ring and
statistics bench build whose parameters appear in a coverage list
(`dv/cov/coverage.mk`), and name those builds in their result line, while
`make test-stats` alone runs them all. A mutant's test stops at the first
failing build of its unit, because one failure kills the row. A killed row
also starts with the build that killed it last time (`FIRST_BUILD`, listed
in `mutants/first_builds.txt`), and `mutants/run.py --write-first` and
`--write-seconds` rewrite that list and the row times from the recorded
results.
`make coverage-unique`, after the coverage runs, lists for each run the
lines, branches and cover points that no other run hits, and the runs that
can go together without moving a figure. On that basis the coverage lists
of the unit benches keep 19 of their 74 builds, which hit and hold every
line and branch point that the 74 do, for 916 of 4,065 CPU seconds
(`make coverage-spare` runs the other 55 and repeats the check). Every one
of the 74 builds still runs in the unit regressions on the simulator, but
for the four statistics builds that CI leaves to coverage. The top-level
coverage runs went through the same cut. CI keeps 25 of the 85
(`COV_TOP_RUNS`), from six of the nine builds, which with the unit runs hit
and hold every line, branch and cover point that all 109 runs do, for 3,954
of 11,695 CPU seconds with the compiles. The other 60 run once each on the
simulator, in the build of `run_top.sh` with the same parameters, and
`run_top.sh -c` fails when one of them has no such build or more than one.
`make coverage-top-spare` runs them under coverage beside the CI runs and
repeats the check, which fails when the kept runs miss a point. A test added
to `test_top.py`, `test_review.py`, `test_corners.py`, `test_factor_top.py`
or `test_segments.py` runs on the simulator in CI (in small_l2 or small_up,
review, corners, factor_b or seg_bl4), and under coverage only once it is
added to `COV_TOP_RUNS`.

Targets outside CI:

| Target | Run | Time |
|---|---|---|
| `make synth` | synthesis of the default build, reports in `build/syn/default/` | about 2 min on 8 cores |
| `make pnr` | synthesis and layout of the two layouts below, with their report | 10 min on 3 cores |
| `make eq` | equivalence of the synthesized default build with the RTL, after `make synth` | about 8 min on 3 threads |
| `make eq-pnr` | equivalence of both routed netlists with the RTL, after `make pnr` | 2 to 7 min |
| `make gl-long` | synthesized small build through `test_host_end_to_end` (eight lines) | synthesis, then 5 to 16 min (10 min beside a CI run) |
| `make test-long` | default datapath, BLOCK_LINES 2 and WINDOW_BLOCKS 2, through a window fill, on a Verilator model (`make test-long-sim` on the simulator) | 11 min on one core (75 min on the simulator) |
| `make test-default-window` | default build through its first window fill and swap (73 lines), on a Verilator model (`make test-default-window-sim` on the simulator) | 131 min on one core with other work on the machine (release 1.1) |
| `make test-segment-window` | default datapath with SEGMENTS 4, BLOCK_LINES 4 and WINDOW_BLOCKS 2 through a segmented window fill (13 lines), on a Verilator model | 18 min on one core, compile included, beside another long run |
| `make test-top-extra` | six top-level builds over five minutes each on the simulator (range_d64, range_mid, target_d64, walker_d36, soak_odd and soak_bl4) and the upset, double-bit, reset and backpressure tests of range_bl16 and range_wb8 (builds range_bl16_faults and range_wb8_faults) | about 130 CPU minutes by the job times kept in `dv/tests/top_seconds.txt`, not yet run alone |
| `make formal-long` | the record FIFO's offer and drain progress proofs, its offer and progress proofs and cover under an upset, and the event writer's progress proof under an upset | each 15 to 75 minutes on a loaded machine (the offer proof 49 minutes in a CI rehearsal); `make formal` runs them with the rest |
| `make coverage-long` | coverage with the engine at D = 64 | not measured |
| `make -C formal secded-every-width` | SECDED single and double flips with free data, BDD proofs at every data width from 4 to 256 bits | 22 min on three jobs |

## Layout

The default build is far past 40,000 cells, so `make pnr` lays out the whole
top level at a reduced build and the factorization engine alone at D = 64,
from one configuration (`pnr/config.mk`) and one SDC (`pnr/ino_pnr.sdc`) at
1,875 ps, with separate minimum and maximum delays on every port. The
reduced build keeps every datapath width (25 x 25 lane multipliers, the
36 x 36 engine multiplier, 48-bit sums, the 72-bit form) and places SRAM
macros. No legal build comes near 40,000 cells, because memories under the
macro limit stay in flops. The figures below were measured by `make pnr`
on this version, whose reduced build has SEGMENTS 2, in 10 minutes on four
cores beside other runs, and `make eq-pnr` proves both routed netlists equal
to the RTL in the strict form (top level in 267 s, engine in 73 s). Both
syntheses before layout have at least 90 ps of setup margin, +164.7 ps for
the top level and +105.4 ps for the engine.

| Figure | Top level (32 / 12 / 12 / 1 / 2 / 2, SEGMENTS 2) | Factorization engine (D = 64) |
|---|---|---|
| Cells after synthesis | 214,525 | 46,753 |
| Cells after layout | 229,330 | 53,681 |
| SRAM macros | 59 | 3 |
| Setup worst slack and TNS, slow corner | +283.38 ps, 0 | +188.88 ps, 0 |
| Setup worst slack and TNS, fast corner | +892.51 ps, 0 | +859.83 ps, 0 |
| Hold worst slack and TNS, slow corner | +35.59 ps, 0 | +41.24 ps, 0 |
| Hold worst slack and TNS, fast corner | +6.05 ps, 0 | +6.96 ps, 0 |
| Core area, utilization | 95,958.1 µm², 42.3 % | 42,462.4 µm², 42.0 % |
| Unrouted nets | 0 of 235,654 | 0 of 55,275 |
| Router DRC violations | 0 | 0 |

The build of the top level is PIXELS / IN_BANDS / DET_BANDS / LANES /
BLOCK_LINES / WINDOW_BLOCKS. The only timing exception is a false path from
i_rst_n during the floorplan's repair, removed before the floorplan's SDC is
written, because the reset has no buffer tree until placement.

## Measured results

The figures below were measured on this repository with the make target
named in the last column. `make test` runs the model self-checks, the unit
regressions, the factorization engine's own testbench at D = 8, 12, 36 and
64, and the top-level suite on the builds listed in the Inowroclaw-RXD Test
Plan, sections 2 and 8, which reach every end of the parameter ranges with
on-board statistics.

| Result | Measured | Target | Make target |
|---|---|---|---|
| Record cycles against T_rec(p) | every record and summary at its scheduled cycle in every top-level test, upset tests and the soak included | never vary | `make test` |
| Sensor port, default build, two lines | tready high throughout | never stalled | `make test` |
| Lane utilization, default build | 78.1 % (138,752 busy of 177,667 cycles) | near 77 % | `make test` |
| Line period, default build | LINE_MIN 140,401 cycles, REC_BASE 1,646, SLOT_CYCLES 542 | LINE_MIN below 150,000 | `make test` |
| Factorization run, D = 64 | 108,797 cycles, 115,271 with a repeated collect pass | within FACTOR_CYCLES = 124,757 | `make test` |
| Score error against float64, on-board W, loaded condition numbers up to 1e5 | worst 2^-12.40 (D = 8), 2^-10.99 (D = 12, at a loaded condition number of 98.6), 2^-14.01 (D = 36) and 2^-14.75 (D = 64) in `test_factor_targets`, 2^-14.34 (D = 8, up to 9.57e4) in `test_factor_target_near_limit`, and 2^-13.73 at 1.49e5 (D = 8), beyond the range, in `test_factor_target_beyond_range` | within 2^-10 | `make test` |
| Score error against float64, host-loaded W, condition numbers up to 1e5 | worst 2^-14.1 (small build), 2^-14.4 (default build) | within 2^-10 | `make test` |
| Flags against float64, pixels more than 1 % from the threshold | 587 compared at D = 8, 12, 36 and 64, no disagreement | all agree | `make test` |
| Default datapath with on-board statistics (BLOCK_LINES 2, WINDOW_BLOCKS 2) | window fill, three runs and two swaps in 9 lines at LINE_MIN, every record and summary bit-exact and at its cycle, tready high, 3,057 flags against float64 with no disagreement, worst score error 2^-15.16 at loaded condition numbers up to 1.51e3, 651 s on the Verilator model | as specified | `make test-long` |
| Default build with on-board statistics (BLOCK_LINES 8, WINDOW_BLOCKS 8) | window fill over 72 lines at LINE_MIN, runs at blocks 8 and 9 and their swaps, one line scored with on-board W: 82 records, summaries included, bit-exact and at their cycles, tready high, 1,023 flags against float64 with no disagreement, worst score error 2^-14.20 at a loaded condition number up to 1.21e3, 131 min on the Verilator model beside other work (compile 32 min), measured on release 1.1 | as specified | `make test-default-window` |
| Global mode on builds with SEGMENTS 2 to 4 | every top-level test of the release passes unchanged with CTRL.SEGMENTED clear, on builds with SEGMENTS 2, 3 and 4 | as before | `make test` |
| Segmented window fill, SEGMENTS 1, 2, 3 and 8 | on-board statistics through a window fill and the swaps of every segment, every record and summary bit-exact and at its cycle, on builds with 16 slots in 1 segment, 16 in 2, 7 in 3 and 8 in 8 (the builds with 8 slots in 4 segments and with 1,024 in 5, RUNS_PER_LINE 3, fill their windows in the tests below); every run start read back at its cycle from FACT_STARTS in run slots 0 to 2 of its line (seg_runs) and on seg_bl4 | as specified | `make test` |
| Default datapath, segmented mode (SEGMENTS 4, BLOCK_LINES 4, WINDOW_BLOCKS 2) | window fill over 12 lines at LINE_MIN, the runs of segments 0 to 3 in lines 8 to 11 and their swaps, line 12 scored with each segment's on-board W: 25 records, summaries included, bit-exact and at their cycles, every ring word of every region as the model holds it, tready high, worst score error 2^-15.49 over the four segments at loaded condition numbers up to 2.47e3, 1,018 flags against float64 with no disagreement, 18 min on the Verilator model, compile included | as specified | `make test-segment-window` |
| Scene of five materials across the swath, 1,024 pixels in 5 segments | segmented mode: worst score error 2^-13.46 against a float64 RX per segment at loaded condition numbers 94 to 7.79e4, 2,039 flags compared with no disagreement, 38 background pixels flagged and all 10 targets; global mode on the same lines: 202 background pixels flagged, 187 of them only in the global mode | within 2^-10, flags agree | `make test` |
| Per-segment outcomes | a pivot failure in one segment marks it stale while the others swap; a low count restarts one segment alone, which scores again from line 24 while the others score from line 12; a low count whose restart lands on the first line of a block, beside the swaps of the other segments, restarts that segment alone, which runs again at block 7; a double-bit upset in the work RAM during the run of segment 2 aborts that run alone, with FACT_STATUS.SEGMENT 2, and the segment keeps its stale half until its next good run; double-bit upsets in one region of a complete entry and of the accumulating entry, and in one segment's W and mu RAMs, act on that segment only | as specified | `make test` |
| Mode changes and uploads | global to segmented and back in mid-stream and during a run with host banks present, a change written during a run taking effect at the next line with the run's half invalidated, a restart and a band-map commit in the segmented mode, uploads of several segments, a segment change during an open upload refused with SLVERR | as specified | `make test` |
| Walker in the global mode, SEGMENTS 4 | over 16 lines in the global mode no read past region 0, no ring error and no word waiting longer than the full-sweep period of 30 cycles (longest 19); in the segmented mode every word of every region read within 63 cycles (longest 57); back in the global mode region 0 alone again (longest 11); no walker read of an entry whose sweep is off | never-written regions untouched | `make test` |
| Single-bit upsets in every memory kind, the work RAM included | no output bit or cycle changed | invisible | `make test` |
| Double-bit upsets in every memory kind | handled as the error table states | as specified | `make test` |
| Upsets in one copy of the triplicated steering registers of the tables, ring, scatter accumulator, coefficient banks, transposer and row accumulator | no misdirected or lost write in the unit testbenches, every bit of every copy flipped | invisible | `make test` |
| Upsets in one copy of the scatter's block counts, the engine's window count and MIN_COUNT copy and the register port's channel state | unit testbenches: every bit of every copy flipped while in use (while a block accumulates, at its last slot and as the ring takes the count; between the count's sample and the low-count decision and while it is held, at n equal to MIN_COUNT and one below; in every state of the write, read and unit access channels, with AW and W apart and together and B and R held), every output equal in every cycle to the run without upsets; a flip in all three copies of each register is seen | invisible | `make test` |
| Upsets in one copy of the record FIFO's triplicated registers | 1,187 flips at random cycles, each of the 102 copy bits 11 or 12 times, with the RAM full at 125 of them and the FIFO empty at 539: every port equal in every cycle to the run without upsets, 1,936 records with 532 dropped; the same bit flipped in all three copies of each of the 10 registers changes the record stream | invisible | `make test` |
| Upsets in one copy of the event writer's triplicated registers | 6,881 flips over 1,875 copy bits in 36,000 cycles of traffic, with W and AW stalls, B responses due, the ring full, the FIFO full and wrapped bursts: every port equal in every cycle, 11,104 records with 4,531 dropped; a flip in all three copies of each of the 26 registers changes a port | invisible | `make test` |
| Upsets in one copy of the SECDED RAM wrappers' triplicated read and write-back registers | every copy bit flipped twice, at a random cycle and while its register is in use, under owner and walker traffic with single-bit RAM upsets, in every wrapper configuration: outputs and RAM writes equal in every cycle, RAM content right; a flip in all three copies of each bit is seen | invisible | `make test` |
| Upsets in one copy of every triplicated register of the design, top level (build tmr) | 232 registers found at run time, 3,059 bits a copy and 9,177 copy bits, 13,757 upsets 1 to 8 cycles apart over 12 lines with on-board statistics and host traffic (writes with AW and W together and apart, B and R responses held), never two copies of one register within 16 cycles, every bit of every copy flipped by upset 9,193 and every register of the register file in each transfer phase: every record, summary and register read as the model predicts, at its cycle; a flip in all three copies of a threshold is seen | invisible | `make test` |
| Constrained-random soak, three builds (SEGMENTS 2, 3 and 4), seeds 1 to 3 | 18 stretches between resets, each starting in the global or the segmented mode at random, 169 of 289 lines in the segmented mode, 26 mode changes both ways among upsets, commits, restarts, uploads by segment and resets, two segment restarts (one on the first line of a block), 3,122 records as the model predicts on the tap and in memory, every bit of every record and summary compared, 155 double-bit upsets, every segment register read as the model predicts | every record as predicted | `make test` |
| Table commits | a commit takes effect at a first beat 3 cycles (mask) or DET_BANDS + 5 cycles (band map) after the CMD write and one line later at one cycle less, at D = 8 and 12 | as specified | `make test` |
| Run outcomes | every counter and FACT_STATUS as the Inowroclaw-RXD Interface Specification, section 4.6, states for good, low count, pivot, range, abort, three discard causes and stop | as specified | `make test` |
| Bad swept words | one count and one log entry per bad word in the mask, band map, ring entry and W bank over many sweep periods, two bad words held at once and rewritten in either order, a fifth word counted on every read | reported once | `make test` |
| Walker sweep | every swept word read within the period of the Inowroclaw-RXD Specification, section 6.1, on five builds | every word | `make test` |
| SECDED, widths 10 to 256 | every single flip corrected, every double flip detected (exhaustive simulation) | all | `make test` |
| SECDED proofs | single and double flips with free data at 10, 32, 69, 76, 96, 128 and 192 bits by BDDs; five planted codec faults each give a counterexample | full width, free data | `make formal` |
| Record FIFO | order, no loss or duplicate, overflow flagged, progress within 5 cycles, each also with one bit of one copy of a triplicated register flipped in a cycle of the solver's choice: unbounded proofs | pass | `make formal` |
| Event writer progress | a W beat within 8 cycles while a record is held, and the same with one bit of one copy of a writer register flipped in a cycle of the solver's choice: bounded proofs to depth 30 | pass | `make formal` |
| SECDED RAM wrapper, TMR register, sequencer latency | one access per cycle, write-back cancelled by an owner write, corrected read, also with one bit of one copy of a read or write-back register flipped in any cycle, a bad word reported exactly when it is not held, single upset never seen, fixed start latency at the small, default, odd, min and max builds: unbounded proofs | pass | `make formal` |
| Scatter chains and ring entry access, segmented statistics | every segment's chain ends the block in the final entry of the pair, and no ring entry RAM sees two accesses in one cycle, with the sequencer's schedule and the mode, restarts and segment restarts free, at 3 slots in 2 segments and 4 slots in 3 segments: unbounded proofs (k-induction, depth 12), each also rejecting a planted fault | pass | `make formal` |
| Coefficient bank access, segmented statistics | no W or mu RAM takes two of a score or feed read, a run write and a host write in one cycle, and the bank's own checks hold, with the schedule, runs and host writes free under the rules of the Inowroclaw-RXD Test Plan, section 6, at 3 slots in 2 segments and 4 slots in 3 segments: unbounded proofs (k-induction, depth 12) in 7 and 9 s; two planted faults (a write steered to the active half, run writes let through in the host-loaded mode) rejected by each | pass | `make formal` |
| Formal run | every task passes: 56 proofs (42 solver tasks and 14 BDD widths), 8 cover tasks, the five planted codec faults and the eight planted faults of the segment proofs, each rejected; on this version every task of CI passed in the CI rehearsal, the record FIFO's offer proof included, and the five proofs of `make formal-long` were not run (the event writer's RTL and its proof harness changed with the write-response ready, so its progress proof under an upset is not rerun) | pass | `make formal` |
| Line and branch coverage | 98.3 % lines (4,478 of 4,556), 98.7 % branches (1,230 of 1,246) over the 49 coverage runs of CI (25 top-level, 24 unit), the engine at D = 8, 12 and 36 included, in a CI rehearsal of this version before the range builds' fault tests left CI (they ran on the simulator, not under coverage); lowest unit rtl/prim at 91.7 % lines, then rtl/regs at 95.5 % | 90 % | `make coverage` |
| Cover points | 83 points: 81 hit, among them every point of the per-segment outcomes and mode changes, and 2 unreachable by construction (known issue 3) | every point | `make coverage` |
| Mutants | 84 rows in every unit, 27 of them drawn in the lines of the segmented statistics: 68 killed, 14 proved equivalent by a sequential miter, each proof also finding a planted fault, 2 waived (M08, M10) | all accounted for | `make mutants` |
| Synthesis, default build (SEGMENTS 4), slow corner | 620,873 cells, 150,352 registers, 543,215 µm² with SRAM macros | | `make synth-check` |
| Timing at 1,875 ps, static timing of the synthesized netlist, data pins | worst slack +116.5 ps (a coefficient bank's mu RAM walker address), total negative slack 0; every unit at +116.5 ps or more | 0 or more, with 90 ps of margin | `make synth-check` |
| Triplicated registers kept by synthesis | 6,612 bits in each of three copies: ring 2,683, coefficient banks 952, writer 721, sequencer 642, ingest 446, register file 397, scatter accumulator 294, factorization engine 269, transposer 202, record former 6 | every copy | `make synth-check` |
| Equivalence, synthesized default build with SEGMENTS 4 (604,802 cell and macro instances in the written netlist) | proved in the strict form, from any power-up state with x in the RTL free, in 700 s beside a CI run | exit 0 | `make eq` |
| Equivalence, routed netlists | both proved in the strict form, top level (SEGMENTS 2) in 267 s, engine in 73 s, beside other runs | exit 0 | `make eq-pnr` |
| Gate level, synthesized small build with SEGMENTS 2 (248,378 cells) | from unknown state with the kit's cell models, every control output known from the second reset cycle on; `test_long_line` with cell models written from the Liberty functions, every record at its cycle and in memory | pass | `make gl` |
| Gate level, eight lines (248,378 cells) | `test_host_end_to_end` with cell models written from the Liberty functions passes with every record at its cycle and a worst score error of 2^-14.09, 601 s of simulation beside a CI run | pass | `make gl-long` |
| CI time, clean clone, empty HOME, 8 cores | 111 min (6,633 s, 799 CPU minutes) in a rehearsal of this version that passed, its first half hour beside an equivalence check and a gate-level run; the changes after it (known issue 1) were not measured | near 30 min | `.ci/run` |

The worst setup slack, cells and area of each unit from the same synthesis
run are listed below (static timing of the synthesized netlist, data pins
only). A unit counts the cells in the fan-in of its own registers, so logic
shared between units counts in each, and the score lanes count again in the
score engine.

| Unit | Slack (ps) | Cells | Area (µm²) |
|---|---|---|---|
| score engine (lanes included) | +146.8 | 225,343 | 34,013.2 |
| scatter accumulator (lanes included) | +251.9 | 61,966 | 9,547.0 |
| ingest | +270.1 | 32,379 | 7,327.2 |
| transposer | +361.7 | 8,010 | 162,094.9 |
| statistics ring | +145.2 | 93,261 | 260,759.3 |
| coefficient banks | +116.5 | 110,622 | 43,265.8 |
| record former | +153.8 | 3,522 | 422.2 |
| event writer | +146.1 | 19,400 | 5,631.7 |
| error log | +218.3 | 11,818 | 1,574.5 |
| register file | +117.5 | 10,357 | 1,328.2 |
| sequencer | +143.4 | 7,865 | 1,034.5 |
| factorization engine | +158.0 | 47,439 | 16,977.3 |

## Known issues

Each item is a missing feature, a missed target or a known weakness.

1. CI is not within the hour. A rehearsal of this version in a clean clone,
   with an empty HOME and the distribution's Python, passed in 111 minutes
   (6,633 s, 799 CPU minutes), its first half hour beside an equivalence
   check and a gate-level run. The top-level coverage runs had been cut to
   25 before it, with every figure unchanged. The top-level simulator jobs
   are the bulk of the rest (20,596 CPU s), then the proofs (6,139 s), the
   unit suites (4,601 s) and the engine's jobs (4,236 s). After it the record
   FIFO's offer proof (2,944 s) and the upset, double-bit, reset and
   backpressure tests of range_bl16 and range_wb8 (about 3,400 CPU s) left
   CI, and the default build's job (1,442 s), which make had started
   78 minutes into the run behind the covered list, now starts first. No
   rehearsal was run since.
2. The mutant proofs use a sequential miter of the original and mutated unit
   proved by abc's `dprove`, each with a planted fault that the same proof
   must find, and not eqy. eqy's SAT strategy was seen to pass a planted
   fault in a partition that holds a register of one side only, because its
   base case takes contradictory initial-value constraints. The proofs start
   from the all-zero state with every input free and compare the outputs,
   with two exceptions. The proof of M38 compares the score engine's row
   tracker registers too, because its planted fault was undecided at the
   outputs within abc's conflict limit after 1,082 s. The proof of M88 (the
   score lane loads the slot's W exponent with every W word instead of word
   0) holds only under an input rule, which a harness in `mutants/` applies
   to the lane: every later W word of a slot carries the exponent of its
   word 0. It compares the lane's norm exponent register too. The
   coefficient bank gives that rule, and the score engine's `a_exp_steady`
   assertion checks it in every simulation of the engine, but no proof
   covers the rule itself. The TMR register has one mutant, because only its vote line takes
   an operator of the fixed list. The new lines of the ingest and the score
   engine hold only two sites of the fixed list, so their third rows (M96,
   M99) come from the second list of `mutants/draw.py` (negated condition,
   dropped inversion).
3. Two cover points, `err_rowacc_lost` and `err_fifo_lost`, cannot be hit,
   because those RAMs have no write-back. Three points are hit once only
   (`err_ring_lost`, `err_mask_lost`, `err_mubank_dbl`).
4. A swept memory holds up to four reported bad words. A fifth bad word in
   the same ring entry, bank RAM or table copy is counted and logged on
   every read until a held word is rewritten (Inowroclaw-RXD Specification,
   section 7).
5. Synthesis slack moves by up to about 150 ps with small changes elsewhere
   in the design, because synthesis takes other structures for unchanged
   logic, so an unrelated change can take away the 90 ps margin. This
   version has at least 90 ps of margin in each of the three syntheses
   (`make synth-check` for the default build, `make pnr` for the reduced
   top level and the engine alone): +116.5 ps, +164.7 ps and +105.4 ps.
   Synthesis meets the clock with buffer trees on nets of 16 or more
   register pins and a 5 % derate in its layout estimate.
6. Some flops stay plain, because one upset there changes one result, like
   any datapath flop, and can neither misplace a stored word nor lose,
   repeat or reorder a record. The factorization engine's datapath, its work
   RAM requests and their address tags can write a wrong work RAM word, and
   the ring's window sums and their read enables can change one window sum,
   so one run can end with a wrong W, which the next good run replaces. The
   form step's ring error flags can repeat a collect pass or abort one run.
   In every RAM wrapper the read data, read valid and uncorrectable flags,
   the held codeword, the event register and the walker's address and pulse
   stay plain, with the effects that the Inowroclaw-RXD Specification,
   section 7, lists (one word or one event, never a write to a wrong
   address). Record data registers in the FIFO and the writer change bits
   of one record only, and the register file's read data and response codes
   change one response only.
7. The top level's layout is at 229,330 cells, not near 40,000, and the
   hold margins at the fast corner are +6.05 ps (top level) and +6.96 ps
   (engine). The SRAM macros
   have one typical Liberty view, read at both corners.
8. The engine's abandon path (a statistics restart during a run) cannot be
    reached at the top level, because a run ends before the next line starts.
    Only the engine's own testbench exercises it.
9. The line summary carries only the low 7 bits of the line number, because
   the counts, the window mask and the time tag fill the other bits.
10. A strict equivalence check of a routed netlist with a planted fault (one
    XOR cell made an XNOR) ended with no answer (exit 2) after 1,547 s, and
    again from reset after 1,500 s, never with a difference. A failing check
    cannot pass, but it may not point at its cause.
11. The eight-line gate-level run (`make gl-long`) takes 5 to 16 minutes
    and stays outside CI. The gate-level runs other than the start from
    unknown state use cell models written from the Liberty functions,
    because the kit's models are six to seven times slower.
12. The matched-filter mode is not built yet. The specification (sections
    10.9 and 12) and the interface (sections 3, 4.7 to 4.9) define it, and
    the reference model, the float64 reference and the scene generators have
    it, with self-checks of its roundings and of f_k against float64 within
    2^-10 at condition numbers up to 1e5 (`make test-model`). The score
    lanes' filter path, the record former's decisions and target record, the
    coefficient banks' filter words and host staging, the signature table
    (with its proofs) and the matched-filter registers are built and pass
    their unit benches at TARGETS 0, 1, 4 and 8. Not yet built: the
    factorization engine's filter step, the top-level parameter TARGETS and
    the wiring of these units, and so every top-level test, coverage point,
    mutant, synthesis and layout figure of the mode. The units' TARGETS 0
    logic is kept apart by generate blocks, and no equivalence check against
    release 1.1 has passed yet (two attempts on single units gave no
    answer). At integration the constant read cycle of the score lanes
    ((D - 1) x WPB + 1 + k of a slot) must be brought into line with the
    specification's (D x WPB + k), and host-written filter exponents are not
    yet checked against their legal range. The record former alone, with
    LANES 8 and TARGETS 8 and 375 ps port delays, missed 1,875 ps by 50 ps in
    synthesis.
13. The reference model treats the band map as busy only while an accepted
    commit waits for its first beat. A commit during the check of a refused
    map or during the background copy after a swap is refused by the block
    but not predicted by the model. Second commits are tested during a
    running check of a valid map and while a commit waits for its first
    beat, in the ingest unit tests and at the top level.
14. A write response that arrives after a reset for a burst issued before it
    stops the event writer until the next reset. The Inowroclaw-RXD
    Interface Specification, section 1, requires the memory port's slave to
    be reset with `i_rst_n`, so that no such response can come.
