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
* Ping-pong coefficient banks, swapped at the first line of a block, with a
  host upload (host-loaded mode).
* Scrub-on-read write-back, a background sweep of the ring, the coefficient
  banks and the tables, per-memory error counters and a 16-entry error log.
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

## Test command

```
make ci
```

`make ci` runs `lint` (Verilator and slang on every shipped build), `test`
(model self-checks, unit regressions and top-level regressions), `elab` (the
synthesis tool's elaboration check for latches, loops, undriven and multiply
driven nets) and `formal`, then `mutants` and `coverage`. `.ci/run` installs the Python packages and runs
it. Tools and their commands are kept in `tools/`.

## Measured results

The figures below were measured on this repository with the make target
named in the last column. `make test` runs the model self-checks, the unit
regressions, the factorization engine's own testbench at D = 8, 12, 36 and
64, and the top-level suite on the builds listed in `doc/test_plan.rst`,
which reach every end of the parameter ranges with on-board statistics.

| Result | Measured | Target | Make target |
|---|---|---|---|
| Record cycles against T_rec(p) | every record and summary at its scheduled cycle in every top-level test, upset tests included | never vary | `make test` |
| Sensor port, default build, two lines | tready high throughout | never stalled | `make test` |
| Lane utilization, default build | 78.1 % (138,752 busy of 177,667 cycles) | near 77 % | `make test` |
| Line period, default build | LINE_MIN 140,401 cycles, REC_BASE 1,646, SLOT_CYCLES 542 | LINE_MIN below 150,000 | `make test` |
| Factorization run, D = 64 | 108,797 cycles, 115,271 with a repeated collect pass | within FACTOR_CYCLES = 124,757 | `make test` |
| Score error against float64, on-board W, loaded condition numbers up to 1e5 | worst 2^-12.4 (top level, D = 8), 2^-14.3 (factorization testbench, D = 8, 12, 36 and 64) | within 2^-10 | `make test` |
| Score error against float64, host-loaded W, condition numbers up to 1e5 | worst 2^-14.1 (small build), 2^-14.4 (default build) | within 2^-10 | `make test` |
| Flags against float64, pixels more than 1 % from the threshold | 239 compared with on-board W, no disagreement | all agree | `make test` |
| Single-bit upsets in every memory kind, the work RAM included | no output bit or cycle changed | invisible | `make test` |
| Double-bit upsets in every memory kind | handled as the error table states | as specified | `make test` |
| Walker sweep | every swept word read within the period of the specification, section 6.1, on five builds | every word | `make test` |
| SECDED, widths 10 to 256 | every single flip corrected, every double flip detected (exhaustive simulation) | all | `make test` |
| SECDED proofs at 32, 76, 96, 128 and 192 bits | 13 tasks pass | pass | `make formal` |
| Sequencer fixed latency | bounded proof to depth 180 (one line) | pass | `make formal` |
| Line and branch coverage | 98.2 % lines, 98.2 % branches (engine 98.4 % and 99.5 %) | 90 % | `make coverage` |
| Mutants | 34 rows: 29 killed, 3 proved equivalent, 2 waived (M07 and M09 left the table when their lines were removed) | all accounted for | `make mutants` |
| Synthesis, default build, slow corner | 486,558 cells, 338,826 µm² with SRAM macros | | `make synth` |
| Timing at 1,875 ps, synthesis estimate with wires and buffering | worst slack +24 ps | 0 or more | `make synth` |
| Timing at 1,875 ps, static timing of the unbuffered netlist | worst slack -150.8 ps (ingest mask table writes), -61.5 ps (ring entry table), every other unit positive | 0 or more | `make synth` |
| Triplicated registers kept by synthesis | 1,404 bits in each of three copies | every copy | `make synth` |

The worst setup slack per unit from the same `make synth` run is listed
below (static timing of the synthesized netlist, data pins only).

| Unit | Slack (ps) | Unit | Slack (ps) |
|---|---|---|---|
| score lanes | +71.6 | coefficient banks | +60.3 |
| scatter lanes | +693.4 | record former | +171.3 |
| scatter accumulator | +236.6 | event writer | +38.4 |
| ingest | -150.8 | error log | +113.1 |
| transposer | +319.1 | register file | +92.5 |
| statistics ring | -61.5 | sequencer | +199.2 |
| factorization engine | +94.8 | | |

## Known issues

Each item is a missing feature, a missed target or a known weakness.

1. Static timing of the synthesized default build misses 1,875 ps by
   150.8 ps after two timing rounds in the RTL. The ingest's mask table
   drives the write enables of its flop RAM with a fan-out of about 40 from
   one register, and the ring's entry table takes the sequencer's block
   number through a subtract and compare in one cycle. The synthesis
   estimate meets the clock, and per-unit figures move by up to 250 ps
   between runs because synthesis trades spare time for area.
2. `test_factor_targets` fails its 2^-10 check at a loaded condition number
   of 1.5e5, beyond the target's range, with 2^-9.5. W keeps nine bits of
   headroom over its largest diagonal entry, so the smallest columns of W
   carry fewer bits than before the review. Inside the range the error is
   2^-12.4.
3. Layout (`make pnr`), equivalence of the routed netlist and the
   gate-level test are not run.
4. The sequencer latency proof is bounded to one line (depth 180).
5. The SECDED proofs for double flips at 76 bits and for 96, 128 and 192
   bits fix the data word at zero and prove separately that the encoder is
   built of XOR cells only, so the result holds for any data by linearity.
6. Coverage is measured on the small builds and on the engine's testbench
   at D = 8 and 12. The default build is too large to compile under
   Verilator here.
7. Mutants M08 and M10 survive and are waived: both change a reset value
   that the schedule overwrites before it is seen. The argument is not
   proved.
8. The elaboration check warns about reads past the end of arrays whose
   size is not a power of two. Simulation gives x there and the netlist any
   value. The netlist has not been simulated from unknown state.
9. An uncorrectable table word found by the walker is counted again on
   every sweep until the table is rewritten by a commit, and an
   uncorrectable ring word read by both a run and the walker is counted
   twice.
10. The line summary carries only the low 7 bits of the line number, because
    the counts, the window mask and the time tag fill the other bits.
11. A statistics restart can never meet a running factorization at the top
    level, because a run ends before the next line starts. The engine's
    abandon path is exercised by its own testbench only.
12. `make ci` took 33 minutes on 8 cores in a clean clone with an empty
    HOME, through `.ci/run`. On a 2-core machine it may take three times as
    long.
