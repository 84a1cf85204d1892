# Inowroclaw-RXD

Inowroclaw-RXD is a radiation-tolerant global RX anomaly flagger for a
1,024-pixel, 256-band pushbroom hyperspectral imager at 3,000 lines per
second. It bins each line into 64 detection bands, scores every pixel with
d = |W(x - mu)|², flags pixels above a run-time threshold, keeps block
statistics for a sliding window, and writes records and line summaries into a
memory ring. Records leave the core at a cycle fixed by build parameters and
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
 AXI4-Lite ──> register file (TMR) ── host upload ────┘          (WINDOW_BLOCKS + 2 entries)
               sequencer (TMR)        error log ──> o_irq
```

## Features

* AXI4-Stream sensor input, 64 bits (four 16-bit samples), never stalled
  after the reset table sweep.
* Run-time band map (bins of 1 to 4 input bands) and bad-column mask, each
  with an active and a shadow copy, checked commits and a background copy.
* Score engine of LANES lanes with four 25 x 25 three-stage multipliers each,
  bit-exact block floating point as the specification defines it.
* Record tap and AXI4 event writer with a SECDED FIFO, 16-beat bursts, up to
  four bursts in flight, and a ring that never overwrites unread records.
* Block statistics (count, band sums, outer-product triangle) in 48-bit
  integers over a ring of WINDOW_BLOCKS + 2 entries, never kept as a running
  sum.
* Ping-pong coefficient banks with a host upload (host-loaded mode).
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
| default (1024 / 256 / 64 / 4) | 541 | 1,643 | 140,142 |
| small (16 / 16 / 8 / 4) | 18 | 72 | 4,842 |
| odd (20 / 13 / 12 / 3) | 34 | 116 | 5,920 |
| min (16 / 8 / 8 / 1) | 18 | 72 | 4,842 |
| max (2048 / 256 / 64 / 8) | 541 | 1,643 | 140,146 |

## Documents

* `doc/specification.rst`: design, schedule, formats, memories, errors.
* `doc/interface.rst`: ports, records, registers, ring protocol, concurrent
  requests.
* `doc/design_review.rst`: review findings and the tests that cover them.
* `doc/test_plan.rst`: builds, features, cover points and planned cases.
* `tools/README.rst`: tool versions and which tool runs each step.

## Test command

```
make ci
```

`make ci` runs `lint` (Verilator and slang on every shipped build), `test`
(model self-checks, unit regressions and top-level regressions), `elab` (the
synthesis tool's elaboration check for latches, loops, undriven and multiply
driven nets) and `mutants`. `.ci/run` installs the Python packages and runs
it. Tools and their commands are kept in `tools/`.

## Measured results

The figures below were measured on this repository with the make target
named in the last column. `make test` runs the top-level suite on seven small
builds (table in `doc/test_plan.rst`) and the default build.

| Result | Measured | Target | Make target |
|---|---|---|---|
| Record cycles against T_rec(p) | every record and summary at its scheduled cycle in every top-level test, upset tests included | never vary | `make test` |
| Sensor port, default build, two lines | tready high throughout | never stalled | `make test` |
| Lane utilization, default build | 78.0 % (138,496 busy of 177,667 cycles) | near 77 % | `make test` |
| Line period, default build | LINE_MIN 140,142 cycles, REC_BASE 1,643, SLOT_CYCLES 541 | LINE_MIN below 150,000 | `make test` |
| Score error against float64, condition numbers 1 to 1e5 | worst 2^-15.6 (model, bit-exact with the RTL), 2^-14.1 (small build), 2^-14.4 (default build) | within 2^-10 | `make test` |
| Flags against float64, pixels more than 1 % from the threshold | no disagreement | all agree | `make test` |
| Single-bit upsets in every memory kind | 203 injected, no output bit or cycle changed | invisible | `make test` |
| Double-bit upsets in every memory kind but the work RAM | handled as the error table states | as specified | `make test` |
| SECDED, widths 10 to 256 | every single flip corrected, every double flip detected (exhaustive simulation) | all | `make test` |
| SECDED proofs at 32, 76, 96, 128 and 192 bits | 13 tasks pass | pass | `make formal` |
| Sequencer fixed latency | bounded proof to depth 180 (one line) | pass | `make formal` |
| Line and branch coverage | 99.1 % lines, 98.4 % branches | 90 % | `make coverage` |
| Mutants | 30 of 30: 25 killed, 3 proved equivalent, 2 waived | all accounted for | `make mutants` |
| Synthesis, default build, slow corner | 404,512 cells, 316,039 µm² with SRAM macros | | `make synth` |
| Timing at 1,875 ps, synthesis estimate with wires and buffering | worst slack +21.9 ps | 0 or more | `make synth` |
| Timing at 1,875 ps, static timing of the unbuffered netlist | worst slack -226.7 ps (score-lane multiplier stage 1) | 0 or more, after layout | `make synth` |
| Triplicated registers kept by synthesis | 1,269 bits in each of three copies | every copy | `make synth` |

## Known issues

Each item is a missing feature, a missed target or a known weakness.

1. The factorization engine is not built. Scores use coefficients only in
   host-loaded mode, the window port of the statistics ring has no reader,
   LOAD_SHIFT and MIN_COUNT have no effect, PIVOT_FAILS stays 0 and the
   stale bit is never set. The restart on a low window count, the pivot
   failure and the 72-bit form step are planned (`doc/test_plan.rst`,
   section 5).
2. Layout (`make pnr`), equivalence of the routed netlist and the
   gate-level test are not run. Timing is known only from synthesis: the
   synthesis estimate meets 1,875 ps, but static timing of the unbuffered
   netlist still fails on the first multiplier stage of the score and
   scatter lanes (figures above).
3. The sequencer latency proof is bounded to one line (depth 180).
4. The SECDED proofs for double flips at 76 bits and for 96, 128 and 192
   bits fix the data word at zero and prove separately that the encoder is
   built of XOR cells only, so the result holds for any data by linearity.
5. Coverage is measured on the small builds. The default build is too large
   to compile under Verilator here.
6. Mutants M08 and M10 survive and are waived: both change a reset value
   that the schedule overwrites before it is seen. The argument is not
   proved.
7. The elaboration check warns about reads past the end of arrays whose
   size is not a power of two. Simulation gives x there and the netlist any
   value. The netlist has not been simulated from unknown state.
8. An uncorrectable table word found by the walker is counted again on
   every sweep until the table is rewritten by a commit.
9. The line summary carries only the low 7 bits of the line number, because
   the counts, the window mask and the time tag fill the other bits.
10. CI took 24 minutes on 8 cores in a clean clone. On a 2-core machine it
    may take three times as long.
