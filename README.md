# Inowroclaw-RXD

Inowroclaw-RXD is a radiation-tolerant global RX anomaly flagger for a
1,024-pixel, 256-band pushbroom hyperspectral imager at 3,000 lines per
second. It bins each line into 64 detection bands, scores every pixel with
d = |W(x - mu)|², flags pixels above a run-time threshold, keeps block
statistics for a sliding window, refreshes W and mu on board once per block
with a fixed-schedule Cholesky factorization, and writes records and line
summaries into a memory ring. Records leave the core at a cycle fixed by build parameters and
the pixel index. Every SRAM carries a Hsiao SECDED code, and configuration
and sequencer state are triplicated.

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
  A swept memory reports a bad word once until its owner rewrites it.
* AXI4-Lite register file, C header in `sw/ino_rxd_regs.h`.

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

## Documents

* `doc/specification.rst`: design, schedule, formats, memories, errors.
* `doc/interface.rst`: ports, records, registers, ring protocol, concurrent
  requests.
* `doc/design_review.rst`: review findings and the tests that cover them.
* `doc/test_plan.rst`: builds, features, cover points and engine cases.
* `tools/README.rst`: tool versions and which tool runs each step.
* `CHANGELOG.md`: changes since the previous landing.

## Test command

```
make ci
```

`make ci` runs, on one set of job slots, `lint` (Verilator and slang on
every shipped build), `elab` (the synthesis tool's elaboration check, which
fails on any latch, loop, undriven or multiply driven net and on any
warning), `test` (model self-checks, unit regressions and top-level
regressions), `formal`, `synth-check` (synthesis and static timing of the
default build) and the coverage runs, then `mutants`. `.ci/run` installs the
Python packages and runs it. Tools and their commands are kept in `tools/`,
whose README gives their versions and which tool runs each step.

Targets outside CI:

| Target | Run | Time |
|---|---|---|
| `make synth` | synthesis of the default build, reports in `build/syn/default/` | about 2 min on 8 cores |
| `make pnr` | synthesis and layout of the two layouts below, with their report | 13 min on 3 cores |
| `make eq` | equivalence of the synthesized default build with the RTL, after `make synth` | 10 min on 3 threads |
| `make eq-pnr` | equivalence of both routed netlists with the RTL, after `make pnr` | 3.6 min |
| `make gl` | synthesized small build: one top-level test, and a start from unknown state | 88 min, of which 79 min for the test |
| `make test-long` | default datapath, BLOCK_LINES 2 and WINDOW_BLOCKS 2, through a window fill | 75 min on one core |
| `make test-default-window` | default build through its first window fill and swap | not run to the end, about 4 h of one core |
| `make coverage-long` | coverage with the engine at D = 64 | not measured |
| `make -C formal secded-long` | SECDED double flips with free data at 96, 128 and 192 bits | undecided, see the known issues |

## Layout

The default build is far past 40,000 cells, so `make pnr` lays out the whole
top level at a reduced build and the factorization engine alone at D = 64,
from one configuration (`pnr/config.mk`) and one SDC (`pnr/ino_pnr.sdc`) at
1,875 ps, with separate minimum and maximum delays on every port. The
reduced build keeps every datapath width (25 x 25 lane multipliers, the
36 x 36 engine multiplier, 48-bit sums, the 72-bit form) and places SRAM
macros. No legal build comes near 40,000 cells, because memories under the
macro limit stay in flops. The figures below were measured by `make pnr`.

| Figure | Top level (32 / 12 / 12 / 1 / 2 / 2) | Factorization engine (D = 64) |
|---|---|---|
| Cells after synthesis | 165,586 | 44,413 |
| Cells after layout (no fill, decap or tap) | 181,176 | 50,577 |
| SRAM macros | 59 | 3 |
| Setup worst slack and TNS, slow corner | +270.70 ps, 0 | +386.84 ps, 0 |
| Setup worst slack and TNS, fast corner | +887.54 ps, 0 | +795.62 ps, 0 |
| Hold worst slack and TNS, slow corner | +27.83 ps, 0 | +34.06 ps, 0 |
| Hold worst slack and TNS, fast corner | +0.66 ps, 0 | +8.09 ps, 0 |
| Core area, utilization | 79,334.6 µm², 42.4 % | 41,687.0 µm², 41.8 % |
| Unrouted nets | 0 of 187,238 | 0 of 52,160 |
| Router DRC violations | 0 | 0 |

The build of the top level is PIXELS / IN_BANDS / DET_BANDS / LANES /
BLOCK_LINES / WINDOW_BLOCKS. The only timing exception is a false path from
i_rst_n during the floorplan's repair, removed before the floorplan's SDC is
written, because the reset has no buffer tree until placement.

## Measured results

The figures below were measured on this repository with the make target
named in the last column. `make test` runs the model self-checks, the unit
regressions, the factorization engine's own testbench at D = 8, 12, 36 and
64, and the top-level suite on the builds listed in `doc/test_plan.rst`,
which reach every end of the parameter ranges with on-board statistics.

| Result | Measured | Target | Make target |
|---|---|---|---|
| Record cycles against T_rec(p) | every record and summary at its scheduled cycle in every top-level test, upset tests and the soak included | never vary | `make test` |
| Sensor port, default build, two lines | tready high throughout | never stalled | `make test` |
| Lane utilization, default build | 78.1 % (138,752 busy of 177,667 cycles) | near 77 % | `make test` |
| Line period, default build | LINE_MIN 140,401 cycles, REC_BASE 1,646, SLOT_CYCLES 542 | LINE_MIN below 150,000 | `make test` |
| Factorization run, D = 64 | 108,797 cycles, 115,271 with a repeated collect pass | within FACTOR_CYCLES = 124,757 | `make test` |
| Score error against float64, on-board W, loaded condition numbers up to 1e5 | worst 2^-11.41 (D = 8), 2^-10.99 (D = 12), 2^-12.58 (D = 36), 2^-12.55 (D = 64) at the top level, 2^-14.3 in the factorization testbench | within 2^-10 | `make test` |
| Score error against float64, host-loaded W, condition numbers up to 1e5 | worst 2^-14.1 (small build), 2^-14.4 (default build) | within 2^-10 | `make test` |
| Flags against float64, pixels more than 1 % from the threshold | 587 compared at D = 8, 12, 36 and 64, no disagreement | all agree | `make test` |
| Default datapath with on-board statistics (BLOCK_LINES 2, WINDOW_BLOCKS 2) | window fill, three runs and two swaps in 9 lines at LINE_MIN, every record and summary bit-exact and at its cycle, tready high, 3,057 flags against float64 with no disagreement | as specified | `make test-long` |
| Single-bit upsets in every memory kind, the work RAM included | no output bit or cycle changed | invisible | `make test` |
| Double-bit upsets in every memory kind | handled as the error table states | as specified | `make test` |
| Constrained-random soak, three builds, seeds 1 to 3 | 297 accepted lines in 18 stretches between resets, 1.56 M cycles, 3,335 records as the model predicts on the tap and in memory, 86 double-bit and 5,294 single-bit upsets | every record as predicted | `make test` |
| Run outcomes | every counter and FACT_STATUS as the interface specification, section 4.6, states for good, low count, pivot, range, abort, three discard causes and stop | as specified | `make test` |
| Bad swept words | one count and one log entry per bad word in the mask, band map, ring entry and W bank over many sweep periods, one more after the owner rewrites the word | reported once | `make test` |
| Walker sweep | every swept word read within the period of the specification, section 6.1, on five builds | every word | `make test` |
| SECDED, widths 10 to 256 | every single flip corrected, every double flip detected (exhaustive simulation) | all | `make test` |
| SECDED proofs | single flips with free data at 10, 32, 69, 76, 96, 128 and 192 bits, double flips with free data at 10, 32, 69 and 76 bits, double flips at 96, 128 and 192 bits with zero data and an XOR-only encoder | full width, free data | `make formal` |
| Record FIFO | order, no loss or duplicate, overflow flagged, progress within 5 cycles: unbounded proofs | pass | `make formal` |
| Event writer progress | a W beat within 8 cycles while a record is held, bounded proof to depth 30 | pass | `make formal` |
| SECDED RAM wrapper, TMR register, sequencer latency | one access per cycle, write-back cancelled by an owner write, corrected read, single upset never seen, fixed start latency: unbounded proofs | pass | `make formal` |
| Formal run | 30 tasks pass in 4 min 37 s on three jobs | pass | `make formal` |
| Line and branch coverage | 98.4 % lines, 98.3 % branches over 127 runs, the engine at D = 8, 12 and 36 and the range build range_bl16 included; lowest unit rtl/prim at 91.6 % lines | 90 % | `make coverage` |
| Cover points | 71 points: 50 hit, 2 unreachable by construction, 17 not reached and listed (known issue 5); the engine's low-count and abort points were hit once their bind was mended, in the engine testbench | every point | `make coverage` |
| Mutants | 62 rows in every unit: 51 killed, 7 proved equivalent, 2 waived (M08, M10), 2 surviving as known issues (M38, M55) | all accounted for | `make mutants` |
| Synthesis, default build, slow corner | 487,125 cells, 115,637 registers, 338,643 µm² with SRAM macros | | `make synth-check` |
| Timing at 1,875 ps, static timing of the synthesized netlist, data pins | worst slack +18.6 ps, total negative slack 0 | 0 or more | `make synth-check` |
| Triplicated registers kept by synthesis | 1,404 bits in each of three copies | every copy | `make synth-check` |
| Equivalence, synthesized default build (486,622 cells, 118 macros) | proved from reset, with x in the RTL taken as don't-care | exit 0 | `make eq` |
| Equivalence, routed netlists | engine proved in the strict form, top level from reset with x as don't-care | exit 0 | `make eq-pnr` |
| Gate level, synthesized small build (243,735 cells) | test_host_end_to_end passes with every record at its cycle; from unknown state every control output is known from the second reset cycle on | pass | `make gl` |
| CI time, clean clone, empty HOME, 8 cores | checks, tests and coverage 62 min with other work on the machine, then the mutants, 11 min on eight jobs in a clean clone | near 30 min | `.ci/run` |

The worst setup slack, cells and area of each unit from the same synthesis
run are listed below (static timing of the synthesized netlist, data pins
only). A unit counts the cells in the fan-in of its own registers, so logic
shared between units counts in each, and the score lanes count again in the
score engine.

| Unit | Slack (ps) | Cells | Area (µm²) |
|---|---|---|---|
| score engine (lanes included) | +93.1 | 234,269 | 35,183.1 |
| scatter accumulator (lanes included) | +263.8 | 60,493 | 9,235.0 |
| ingest | +100.4 | 27,238 | 6,685.9 |
| transposer | +343.9 | 6,202 | 161,860.9 |
| statistics ring | +18.6 | 60,168 | 90,983.4 |
| coefficient banks | +173.8 | 24,813 | 10,592.2 |
| record former | +163.8 | 2,695 | 316.7 |
| event writer | +106.6 | 10,637 | 4,597.7 |
| error log | +167.7 | 7,879 | 1,159.2 |
| register file | +132.0 | 6,639 | 856.6 |
| sequencer | +275.4 | 6,702 | 879.0 |
| factorization engine | +61.7 | 44,582 | 16,610.8 |

## Known issues

Each item is a missing feature, a missed target or a known weakness.

1. The default build's first window fill and swap (`make test-default-window`,
   73 lines) has not been run to the end. It reached line 12 in 54 minutes and
   needs about 4 hours of one core.
2. SECDED double flips at 96, 128 and 192 bits are proved with zero data and
   a proof that the encoder is built of XOR cells only, so the result holds
   for any data by linearity. The free-data proofs
   (`make -C formal secded-long`) did not finish in 15 minutes with any
   engine. The free-data proofs that do finish rely on Yosys's experimental
   XOR-tree balancing pass.
3. Mutants M38 (score engine row tracker) and M55 (engine multiplier) survive
   and are listed in `mutants/known_issues.tsv`. Both are equivalent by
   reasoning, but no equivalence proof finished or could be trusted. An eqy
   setup with the multiplier's pipeline registers left unmatched passed a
   planted fault that changes the product, so proofs across registers
   without reset are not trusted until that is understood. The TMR register
   has one mutant, because only its vote line takes an operator of the fixed
   list.
4. `test_factor_target_beyond_range` fails its 2^-10 check at a loaded
   condition number of 1.49e5 (D = 8), beyond the target's range, with
   2^-9.53. W keeps nine bits of headroom over its largest diagonal entry, so
   the smallest columns of W carry fewer bits. Inside the range the worst is
   2^-10.99 (D = 12), at a loaded condition number of only 99, less than one
   bit from the target.
5. Seventeen cover points are not reached by any test and are listed with
   reasons in `dv/cov/cover_waivers.txt`: row accumulator upsets and a
   single-bit FIFO upset at the top level under Verilator, a double-bit mu bank
   upset, a second correction while the first waits for its write-back,
   HOST_MODE cleared during an open upload, the FIFO half and full while the
   memory port stalls, bins of 3 and 4 bands in a coverage build, and two
   test plan scenarios whose cover expressions need checking.
6. A swept memory that holds one reported bad word stays quiet about a second
   bad word until the first is rewritten, so a second bad word that is
   rewritten first is never counted (specification, section 7).
7. The write-back capture path after the SECDED decode in the RAM wrappers
   has the least slack of the design (+18.6 ps in the statistics ring), and
   synthesis meets it only with buffer trees on nets of 16 or more register
   pins and a 5 % derate in its layout estimate.
8. The table RAMs' per-copy select and port registers and the ring's early
   window test are plain flops reloaded every cycle. An upset there
   misdirects one access for one cycle, and a misdirected write puts a valid
   codeword into the active copy, which SECDED cannot detect.
9. The soak compares the stale bit only on lines scored by a valid on-board
   bank (250 bits left open over the CI seeds), and flips only sample bits of
   row accumulator and transposer words, because the specification does not
   say whether an uncorrectable word's saturation and mask bits are used.
10. The top level's layout is at 165,586 cells, not near 40,000, and its hold
    margin at the fast corner is +0.66 ps. The SRAM macros have one typical
    Liberty view, read at both corners.
11. The engine's abandon path (a statistics restart during a run) cannot be
    reached at the top level, because a run ends before the next line starts.
    Only the engine's own testbench exercises it.
12. The line summary carries only the low 7 bits of the line number, because
    the counts, the window mask and the time tag fill the other bits.
13. CI takes over an hour, not half an hour: checks, tests and coverage
    took 62 minutes in a clean clone while other work shared the machine,
    and the mutants follow them in 11 minutes, with eqy proofs of up to 10
    minutes each.
14. The equivalence checks of the full-size build and of the routed top
    level start from reset and take x in the RTL as don't-care. They were set
    so while the ring still read past an array end and RAMs without
    write-back left their holding registers undriven. Both are mended, but
    the strict form has not been run since (it gave no answer in 30 minutes
    before).
15. The gate-level run takes 88 minutes, so it is outside CI.
16. The sequencer latency proof is unbounded at the small build only.
    Induction does not converge at the default build.
