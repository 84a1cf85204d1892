# Changelog

## Unreleased

### Design
* Matched-filter mode, units not yet joined at the top level: the score
  lanes' filter multipliers and F_k, the record former's exact threshold
  compares, best-target choice, binary32 conversion and target record, the
  coefficient banks' filter words, constant reads and host staging word,
  the signature table with its block-start commit and background copy, and
  the matched-filter registers with the C header. Each has a parameter
  TARGETS, 0 by default, and the block is unchanged.
* Specification of the mode and of the factorization engine's filter step.
* STATUS.BANDMAP_REFUSED stays set when a commit is refused while an
  earlier commit's check runs. The end of a check sets the flag only when
  it refuses its own commit, and a commit taken for checking clears it.
* `o_m_axi_bready` is low while `i_rst_n` is low, so no write response is
  taken in reset. A response counts only on its handshake.
* The specifications state the lead of a register write, the framing of a
  line whose last beat lacks tlast, the swap window of host writes and
  UPLOAD_DONE, the fields of the error log, the layout of a ring word, the
  idle segments' LIVE_BLOCKS, UPLOAD_OPEN for every segment, the summary's
  dropped count and the reset rule of the memory port.

### Verification
* Model, float64 reference and scenes for the matched-filter mode, unit
  benches of the new paths at TARGETS 1, 4 and 8, and proofs of the
  signature table's single access and commit timing.
* Six long top-level builds run under `make test-top-extra`, outside CI.
* CI keeps 25 of the 85 top-level coverage runs, which hit and hold every
  point that the 85 do, and runs the other 60 on the simulator.
  `make coverage-top-spare` checks the choice.
* A mutant row with an equivalence proof tries the proof before its test.
* The record FIFO's offer proof and the upset, double-bit, reset and
  backpressure tests of range_bl16 and range_wb8 run outside CI, under
  `make formal-long` and `make test-top-extra`. The default build's job no
  longer waits for the covered list, so it starts first.
* Every concurrent assertion that compares values of more than one cycle
  takes the sampled reset in its antecedent over those cycles, so that it
  holds after a reset of one or two cycles.
* Top-level tests of a band-map commit refused during a check, of resets
  of one and two cycles during a scatter and of the memory port in reset,
  and a testbench check that every ready and valid output is low in reset.
* The reference model keeps STATUS.BANDMAP_REFUSED as the result of the
  last commit and the interrupt event apart from it.

## 1.1

Release 1.1. Changes since release 1.0.

### Design
* The scatter accumulator's block counts, the factorization engine's
  window count with its triple, low-count flag and copy of MIN_COUNT, and
  the register port's channel state are triplicated. The port's state
  covers the write and read states, the valid flags, address, data and
  strobes taken, the reset release flag and the flags, unit select,
  timeout count and request of a unit window access. One upset can no
  longer end a run with a false low count, make a block's count disagree
  with its sums, or answer, join or repeat a register access. The read
  data and response codes stay plain.
* Timing margin of at least 90 ps in synthesis at 1,875 ps, with the clock,
  constraints and settings unchanged. The ring's window sum adds its low
  halves by carry select, and its window test compares block numbers
  without a subtract. The SECDED decoder looks its single-error flag up by
  syndrome, the RAM wrapper enables a walker read before its wait is known
  and drops the read that waits, and a macro tiling has one set of read
  selects for every 16 output bits. Flop RAMs and the record FIFO's output
  slots take their loads in kept copies of 16 bits each. The score lane
  forms x - mu in two parts. The factorization engine scales the largest
  diagonal over two cycles and subtracts by carry select in the mean
  divider. No latency, cycle or result changes.
* Segmented statistics: build parameter SEGMENTS (1 to 8, default 4) and
  CTRL.SEGMENTED. Each segment of contiguous pixel slots keeps its own
  region of every ring entry with its own counts and dead flags, its own
  window and fill count, its own factorization run in a run slot of its
  line, and its own W and mu RAMs, flags, exponent and bank select. With
  the bit clear the block is the global detector of release 1.0.
* The sequencer broadcasts the segment of each slot, the scatter chain's
  parity, the run starts and the segment restarts, and it starts the
  factorization runs, which the engine counted itself before.
* The ring walker sweeps only the regions of the active segments. The ring
  diagnostic window reaches every word of every region, the dead flags and
  every per-segment count, and refuses a select past the entry.
* The RAM wrapper's walker takes its last word from a port.
* New registers BUILD2, UPLOAD_SEG and SEG_STATUS, and the fields
  CTRL.SEGMENTED, STATUS.SEGMENTED and FACT_STATUS.SEGMENT. C header
  updated.
* The register of the CMD pulses is triplicated, so that one upset can no
  longer act as a host command such as an UPLOAD_DONE in mid-upload.
* The C header's DIAG_SEL word field covers bits 28:16, as the ring takes
  it, so that the words past 4,095 of an entry with SEGMENTS 8 and
  DET_BANDS 64 can be selected.
* The region bases of a ring entry come from one package function, shared
  by the scatter accumulator and the ring.
* The SECDED RAM wrapper's write enable leaves out the walker's read term,
  which is never a write, and the ring's window sum picks the upper bits of
  each high half by the carry of its lower bits. Both were on paths that
  missed the clock in synthesis.
* A failed run no longer invalidates an inactive half that waits for its
  swap, so a host upload that ends while a run is going is swapped in at
  the next block, as the model has it.
* A W or mu read issued in the cycle of the read that finds a bad word of
  the same half now returns no data, as the Inowroclaw-RXD Specification,
  section 7, states. It could differ from the model only where a mu band's read cycle
  equals the last W word address (DET_BANDS 8 with two words per band,
  DET_BANDS 16 with three).
* The factorization engine passes its bank write flags in step 5 alone, so
  that an upset of the output unit's plain flags between runs can no
  longer open an inactive half and drop its pending result.
* After a change to the global mode, a ring walker left past region 0
  wraps without a read, so that it never reads a region that the global
  mode does not use.
* An uncorrectable word found by a walker or diagnostic read issued before
  an entry joined the accumulating pair no longer kills the new block.
* A DIAG_SEL write drops a diagnostic read still in flight, whose done
  flag would otherwise come with a word of the new entry's RAM that was
  not read.
* Each column of the on-board W keeps its own fraction. The diagonal of
  the inversion is R_j >> 9 for every column, and the output unit shifts
  each column by its own g_j - gmin on top of the common shift, with the
  largest magnitude taken on that scale and rounded up. A column with a
  large pivot exponent no longer loses g_j - gmin bits of its diagonal,
  which carried into the whole column and put the score error above 2^-10
  near a loaded condition number of 1e5. The run's cycle counts are
  unchanged.

### Specification
* Section 11 of the Inowroclaw-RXD Specification, Segmented Statistics,
  and the registers, diagnostic window and concurrent requests of the new
  mode in the Inowroclaw-RXD Interface Specification.
* The Inowroclaw-RXD Interface Specification gives DIAG_SEL as readable
  with its word in bits 28:16, and states that a write to a unit window
  passes the whole data word without its byte strobes.
* The design review record gains the findings of the segmented plan, S1 to
  S5, each with its covering tests.
* Sections 10.7 and 10.8 of the Inowroclaw-RXD Specification give the
  per-column fraction of W, the diagonal R_j >> 9 and the per-column output
  shift.
* Section 7 of the Inowroclaw-RXD Specification names the plain block
  counts, window count and register port state and what an upset there
  does. Section 11 states the mode a host half keeps and the counts of the
  unused regions after a change to the global mode.

### Verification
* The model follows the segmented mode. New top-level tests of a scene of
  several materials, per-segment outcomes, mode changes, uploads by
  segment, the walker in the global mode and the diagnostic window, on new
  builds with SEGMENTS 1, 4, 5 and 8, one with RUNS_PER_LINE 3, and on the
  odd build with SEGMENTS 3.
* The default datapath in the segmented mode through a window fill
  (`make test-segment-window`), on a Verilator model.
* The default build through its first window fill and swap
  (`make test-default-window`, 73 lines) passes on the release RTL: 82
  records bit-exact and at their cycles, 1,023 flags against float64 with
  no disagreement, worst score error 2^-14.20, 131 min on a Verilator model.
* Every build of the suite names SEGMENTS, and the existing tests run in
  the global mode on builds with SEGMENTS 2 to 4.
* Proofs that no W or mu RAM of the coefficient banks takes two accesses in
  one cycle, at two segmented builds, each rejecting two planted faults. A
  new assertion checks that a registered bank write never goes to a pending
  half.
* Top-level tests of a segment restart on the first line of a block, an
  aborted run of segment 2 and a change of mode written during a run. The
  soak starts each stretch in either mode and changes the mode both ways.
* Cover points of the per-segment outcomes, segment restarts, mode changes,
  lone swaps, uploads and selects, hit in new coverage runs of the seg_bl4
  build.
* Unit tests flip every bit of every copy of the new triplicated registers
  of the scatter accumulator, the factorization engine and the register
  port while they are in use, and one bit of all three copies, which must
  be seen.
* The top-level TMR test flips every bit of every copy of every
  triplicated register, found at run time, and fails naming any copy bit
  that it missed. Its host traffic drives AW and W together and apart and
  holds the B and R responses, and every register of the register file is
  upset in each phase of a transfer.
* The suite holds 271 cocotb tests and 55 model tests, against 266 and 55
  before, and the statistics bench runs 140 test cases, against 134.
  Coverage stays at 98.6 % of lines and 98.7 % of branches, with 81 of 83
  cover points hit.
* Mutant copies take the C header, which the register unit tests read.
  Without it every register row was counted as killed by a missing file.
* Three mutant rows in the new lines of each of the nine units that the
  segmented statistics changed (M72 to M100), drawn only from the lines
  changed since release 1.0. M72, M78, M79, M88 and M91 are proved
  equivalent, and M38 is proved again on the changed score engine.
* The statistics benches share one bench module, which the ring proofs
  take too, one helper module and one runner. The unit benches share one
  class for upsets of one copy of a triplicated register. Repeated steps of the top-level, coefficient and
  ingest tests are shared helpers.
* CI runs every part on one set of job slots, skips the simulator run of a
  test that a coverage run runs on the same parameters and keeps only the
  unit coverage builds that add a point. Mutant runs stop at the first
  failing build.

### Flow
* `.ci/run` installs the pinned Python packages into a virtual environment
  in `build/`, so that it also runs with a distribution's externally
  managed python3.
* The synthesis report lists every endpoint under 90 ps of slack.

## 1.0

Release 1.0. Changes since the previous version.

### Design
* The read flags and read address of every SECDED RAM wrapper, the flag and
  address of its held correction, and the row and read selects of a macro
  tiling are triplicated. The held word loads only on voted values.
* The record FIFO's staging flag, pointers, word count, full and empty
  flags, output queue pointers, count, valid and error flags are
  triplicated. The FIFO takes a word read from its RAM in the cycle given
  by its own triplicated read stages, instead of the RAM wrapper's read
  valid flag.
* The event writer's control is triplicated: the record valid flag, the
  issue pointer, HEAD, the free space, the burst tables, the AW, W and B
  indices, the beat count and the AXI valid flags.
* The register file is split into a write channel and configuration
  module, a read channel, counter and interrupt module and an address
  decoder, with its map in a package of its own. The inversion and form
  steps and the Cholesky unit of the factorization engine, and the
  statistics ring, are split into modules along their steps. Every split
  keeps its ports and behaviour, which a sequential miter against the
  previous version proves, and every file stays under 600 lines of logic.

### Specification
* The stale bit of a record and a summary is the active bank's stale flag,
  whether or not the bank is valid. The stale, host and window fields of a
  line are taken in schedule cycle 1 of the line.
* The host bit of a pixel scored without statistics is clear, and the
  summary's host bit is set when a pixel of the line carries it.
* A bad W or mu word found by the score engine in the middle of a line takes
  the statistics of every pixel slot that had not read all its words
  (Inowroclaw-RXD Specification, section 7).
* The saturation and mask bits of an uncorrectable row accumulator or
  transposer word are used as read, like its samples. Section 6.2 gives the
  layout of both words.

### Verification
* A top-level test flips one bit of one copy of every triplicated register
  of the design, found at run time, under traffic with on-board statistics,
  and compares every record, summary and register read with the model. A
  control flips one bit in all three copies and must be seen.
* Unit tests flip every bit of every copy of the new triplicated registers
  of the RAM wrapper, the record FIFO and the event writer under traffic,
  each with a three-copy control. Their proofs are repeated with one copy
  upset in a cycle of the solver's choice.
* The soak compares every bit of every record and summary and flips any bit
  of row accumulator and transposer words.
* The model decides the no-statistics bit for each pixel slot. New tests
  flip a W or mu word of the active bank just before the score engine reads
  it in the middle of a line, with a host bank and with on-board statistics.
* The long runs of the default datapath (`make test-long`,
  `make test-default-window`) run on a Verilator model without coverage,
  about three times faster than the simulator.

### Flow
* The synthesis report lists the triplicated bits of every unit.

## Previous version

Changes since the version before it.

### Design
* A swept memory holds up to four reported bad words at once, so a second
  bad word is counted when it is found, not after the first is rewritten.
* The write-back holding word of the SECDED RAM wrapper loads on every read
  into an empty holding register, so the decode flags no longer drive its
  load enable.
* The registers that steer writes are triplicated in the ingest tables, the
  statistics ring, the scatter accumulator, the coefficient banks, the
  transposer and the row accumulator. The Inowroclaw-RXD Specification,
  section 7, lists them and the paths left plain.
* The Inowroclaw-RXD Interface Specification states the lead between a CMD
  write and the first beat at which a table commit or a statistics restart
  takes effect: 3 cycles for the mask, DET_BANDS + 5 for the band map, 2
  for a restart.

### Verification
* Corner tests reach the cover points that no test reached, and two test
  plan cover expressions were mended. The soak compares the stale bit on
  host-loaded and unscored lines.
* The top-level environment wakes Python only when the stream, the record
  tap or a modelled engine run is active, and the clock runs in the
  simulator.
* SECDED single and double flips with free data are proved by BDDs at every
  data width of the default build. The sequencer latency proof closes at the
  default, odd, min and max builds as well.
* Mutant survivors are proved equivalent by a sequential miter and abc's
  dprove, each proof with a planted fault it must find. M38 and M55 are
  proved. Three scatter rows left the table with their lines, and three
  were drawn in the scatter's new steering.

### Flow
* Equivalence checks run in the strict form, with no reset and x in the RTL
  left free.
* `make gl` runs a start from unknown state with the kit's cell models and
  a short top-level test with models written from the Liberty functions,
  in CI. The eight-line test moved to `make gl-long`.
* The factorization engine's D = 64 tests and the coverage runs of the odd
  and lane builds run one process a test on a shared compile.

## Version before that

Changes since the version that added the factorization engine.

### Design
* Ingest mask table: RAM requests, addresses and copy selects come from
  flops, and the owner read is taken a cycle ahead.
* Statistics ring: the block-age window test is computed a cycle early from
  registered block numbers, and window sums are added in halves.
* Every array read whose index can pass the end of an array of other than
  2^n entries is bounded.
* A swept memory reports each uncorrectable word once until its owner
  rewrites it.
* Every factorization run outcome has a counter, and FACT_STATUS holds the
  last outcome with its discard cause (RANGE_FAILS, FACT_DISCARDS,
  FACT_STOPS, FACT_ABANDONS, FACT_STARTS, FACT_STATUS).
* Every refused band-map commit raises the BANDMAP_REFUSED interrupt, also
  while the refused status still holds from an earlier refusal.
* The engine's sign-range test is one package function.
* The specification states that while HOST_MODE is set no run changes a
  stale flag, and that a run ended in step 5 marks nothing.

### Verification
* Constrained-random soak on three builds and three seeds each.
* Default datapath with on-board statistics through a window fill
  (`make test-long`), and a target for the default build's first window
  (`make test-default-window`).
* The score target against float64 is a test of its own at D = 8, 12, 36
  and 64. The point beyond the range is a separate known issue.
* Top-level tests of every run outcome and of the report-once rule.
* Proofs of the record FIFO, the event writer, the SECDED RAM wrapper, the
  TMR register, an unbounded sequencer latency proof and SECDED with free
  data, each property also as a concurrent assertion.
* Cover points bound into the top level and the engine, reported with hit
  counts. Coverage adds the engine at D = 36 and a range build.
* Mutants in every unit, 62 rows.

### Flow
* `make synth-check` in CI: synthesis and static timing of the default
  build, with cells, registers and area per unit.
* `make pnr`: layout of a reduced top level and of the engine at D = 64.
* `make eq`, `make eq-pnr` and `make gl`: equivalence and gate-level runs.
* The elaboration check fails on any warning.
* CI runs checks, tests and coverage on one set of job slots, each
  top-level test in a process of its own on a shared compile.
