#!/usr/bin/env bash
# ============================================================================
# run-cocotb.sh : one cocotb regression on the Poppy simulator
# ============================================================================
# Usage: run-cocotb.sh -b BUILD_DIR -t TOPLEVEL -f FILELIST -m TEST_MODULES
#                      [-p PYTHONPATH] [-G NAME=VALUE]... [-D MACRO]...
#                      [-s SEED] [-e TESTCASE_FILTER] [-k KNOWN_ISSUES]
# Fails unless the results file exists, ran at least one test and records
# no failure or error. A failure of a test named in the known-issues file
# (one "module.test reason" per line) is reported and does not fail the run.
# SIM_CACHE=DIR keeps the compiled design in DIR for later runs of the same
# sources and parameters. SIM_COMPILE_ONLY=1 compiles into it and stops.
set -euo pipefail

build=""; top=""; flist=""; modules=""; pypath=""; seed="1"; filter=""; known=""
params=(); defines=()
while getopts "b:t:f:m:p:G:D:s:e:k:" opt; do
  case "$opt" in
    b) build="$OPTARG" ;;
    t) top="$OPTARG" ;;
    f) flist="$OPTARG" ;;
    m) modules="$OPTARG" ;;
    p) pypath="$OPTARG" ;;
    G) params+=("-G" "$OPTARG") ;;
    D) defines+=("-D" "$OPTARG") ;;
    s) seed="$OPTARG" ;;
    e) filter="$OPTARG" ;;
    k) known="$OPTARG" ;;
    *) echo "run-cocotb: bad option" >&2; exit 2 ;;
  esac
done
[[ -n "$build" && -n "$top" && -n "$flist" && -n "$modules" ]] || {
  echo "run-cocotb: -b, -t, -f and -m are required" >&2; exit 2; }

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
mkdir -p "$build"
build="$(cd "$build" && pwd)"
flist="$(cd "$(dirname "$flist")" && pwd)/$(basename "$flist")"
results="$build/results.xml"
rm -f "$results"

export COCOTB_TEST_MODULES="$modules"
export COCOTB_TOPLEVEL="$top"
export COCOTB_RESULTS_FILE="$results"
export COCOTB_RANDOM_SEED="$seed"
export PYGPI_PYTHON_BIN="$(command -v python3)"
export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
# dv/unit holds the classes that the unit benches share
export PYTHONPATH="${pypath:+$pypath:}$root/dv/unit${PYTHONPATH:+:$PYTHONPATH}"
[[ -n "$filter" ]] && export COCOTB_TEST_FILTER="$filter"

cache=()
[[ -n "${SIM_CACHE:-}" ]] && cache=(--cache "$SIM_CACHE")

cd "$build"
status=0

# Without the cocotb plug-in nothing drives the clock, so the run ends at
# time zero and leaves the compiled image in the cache. The cache key leaves
# out the plug-in, the plusargs and the seed.
if [[ "${SIM_COMPILE_ONLY:-0}" == 1 ]]; then
  [[ ${#cache[@]} -gt 0 ]] || { echo "run-cocotb: SIM_COMPILE_ONLY needs SIM_CACHE" >&2; exit 2; }
  poppy sim -F "$flist" --top "$top" "${params[@]}" "${defines[@]}" \
    --timescale 1ns/1ps --seed "$seed" "${cache[@]}" > "$build/compile.log" 2>&1 || status=$?
  if [[ $status -ne 0 ]] || ! ls "$SIM_CACHE"/*.image > /dev/null 2>&1; then
    tail -n 40 "$build/compile.log"
    echo "run-cocotb: compile failed (status $status)"
    exit 1
  fi
  echo "run-cocotb: compiled into $SIM_CACHE"
  exit 0
fi

poppy sim -F "$flist" --top "$top" "${params[@]}" "${defines[@]}" \
  --timescale 1ns/1ps --seed "$seed" "${cache[@]}" \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)" > "$build/sim.log" 2>&1 || status=$?
tail -n 40 "$build/sim.log"

# The simulator reports a failed concurrent assertion in the log and goes on
asserts="$(grep -c '\[ProcAssertFail\]' "$build/sim.log" || true)"
grep -m 5 '\[ProcAssertFail\]' "$build/sim.log" || true

python3 "$root/dv/check_results.py" run-cocotb "$results" "$status" ${known:+--known "$known"} \
  --assertions "${asserts:-0}"
