# Changelog

## Unreleased

Changes since the landing that added the factorization engine.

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
  and 64; the point beyond the range is a separate known issue.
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
