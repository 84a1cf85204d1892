#!/usr/bin/env bash
# ============================================================================
# run-verilator.sh : one cocotb regression on Verilator
# ============================================================================
# Usage: run-verilator.sh -b BUILD_DIR -t TOPLEVEL -f FILELIST -m TEST_MODULES
#                         [-p PYTHONPATH] [-G NAME=VALUE]... [-D MACRO]...
#                         [-s SEED] [-e TESTCASE_FILTER] [-k KNOWN_ISSUES]
# Writes BUILD_DIR/coverage.dat. Fails unless the results file exists, ran
# at least one test and records no failure or error. A failure of a test
# named in the known-issues file is reported and does not fail the run.
# Long runs can leave out what only coverage needs. VERILATOR_COVERAGE=0
# builds without coverage, and then no coverage file is written or required.
# VERILATOR_PUBLIC_DEPTH=N gives VPI access to the top N levels only, where
# every signal is otherwise reachable. VERILATOR_THREADS=N evaluates the
# model on N threads.
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"

build=""; top=""; flist=""; modules=""; pypath=""; seed="1"; filter=""; known=""
params=(); defines=()
while getopts "b:t:f:m:p:G:D:s:e:k:" opt; do
  case "$opt" in
    b) build="$OPTARG" ;;
    t) top="$OPTARG" ;;
    f) flist="$OPTARG" ;;
    m) modules="$OPTARG" ;;
    p) pypath="$OPTARG" ;;
    G) params+=("-G$OPTARG") ;;
    D) defines+=("-D$OPTARG") ;;
    s) seed="$OPTARG" ;;
    e) filter="$OPTARG" ;;
    k) known="$OPTARG" ;;
    *) echo "run-verilator: bad option" >&2; exit 2 ;;
  esac
done
[[ -n "$build" && -n "$top" && -n "$flist" && -n "$modules" ]] || {
  echo "run-verilator: -b, -t, -f and -m are required" >&2; exit 2; }

mkdir -p "$build"
build="$(cd "$build" && pwd)"
flist="$(cd "$(dirname "$flist")" && pwd)/$(basename "$flist")"
results="$build/results.xml"
coverage="$build/coverage.dat"
rm -f "$results" "$coverage"

# File lists of the unit benches name the repository as ${INO_ROOT}
export INO_ROOT="${INO_ROOT:-$root}"

# ============================================================================
# Compile
# ============================================================================
# C++ is built at -O1 to keep the large builds short to compile. The jobs of
# one build are capped so that several builds can share the machine. Runs of
# one build with different test filters can share a compile folder
# (VERILATOR_OBJ), and the lock lets the first of them compile it.
jobs="${VERILATOR_JOBS:-2}"
opt="${VERILATOR_OPT:--O1}"
threads="${VERILATOR_THREADS:-1}"
coverage_on="${VERILATOR_COVERAGE:-1}"
public_depth="${VERILATOR_PUBLIC_DEPTH:-0}"
libdir="$(python3 -m cocotb_tools.config --lib-dir)"
main_cpp="$(python3 -m cocotb_tools.config --share)/lib/verilator/verilator.cpp"
obj="${VERILATOR_OBJ:-$build/obj}"
mkdir -p "$obj"
obj="$(cd "$obj" && pwd)"

# Concurrent assertions stay on in every build. Verilator evaluates logic
# that reads a writable public signal on every call of the model, as it does
# logic fed by the ports, so a model with every signal public runs about four
# times slower on the default build.
instrument=(--coverage-line --coverage-user --no-coverage-toggle)
[[ "$coverage_on" == 0 ]] && instrument=()
visible=(--public-flat-rw)
[[ "$public_depth" -gt 0 ]] && visible=(--public-depth "$public_depth")
threading=()
[[ "$threads" -gt 1 ]] && threading=(--threads "$threads")

status=0
flock "$obj/.lock" verilator --cc --exe --build -j "$jobs" --vpi "${visible[@]}" \
  --prefix Vtop -o Vtop -Mdir "$obj" --top-module "$top" \
  --timescale 1ns/1ps --timing --assert "${instrument[@]}" "${threading[@]}" \
  -Wno-fatal -Wno-lint -Wno-style \
  -F "$flist" "${params[@]}" "${defines[@]}" \
  -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=-O0 OPT_GLOBAL=$opt" \
  -LDFLAGS "-Wl,-rpath,$libdir -L$libdir -lcocotbvpi_verilator" \
  "$main_cpp" > "$build/compile.log" 2>&1 || status=$?
if [[ $status -ne 0 ]]; then
  tail -n 40 "$build/compile.log"
  echo "run-verilator: compile failed (status $status)"
  echo "run-verilator: 0 passed, 1 failed"
  exit 1
fi
[[ "${VERILATOR_COMPILE_ONLY:-0}" == 1 ]] && exit 0

# ============================================================================
# Simulate
# ============================================================================
export COCOTB_TEST_MODULES="$modules"
export COCOTB_TOPLEVEL="$top"
export COCOTB_RESULTS_FILE="$results"
export COCOTB_RANDOM_SEED="$seed"
export PYGPI_PYTHON_BIN="$(command -v python3)"
export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
# Relative entries are taken from the calling folder
abs_path=""
IFS=: read -r -a entries <<< "$pypath"
for entry in "${entries[@]}"; do
  [[ -z "$entry" ]] && continue
  [[ "$entry" == /* ]] || entry="$PWD/$entry"
  abs_path="${abs_path:+$abs_path:}$entry"
done
# dv/unit holds the classes that the unit benches share
export PYTHONPATH="${abs_path:+$abs_path:}$root/dv/unit${PYTHONPATH:+:$PYTHONPATH}"
[[ -n "$filter" ]] && export COCOTB_TEST_FILTER="$filter"

plusargs=(+verilator+seed+"$seed")
required=()
if [[ "$coverage_on" != 0 ]]; then
  plusargs+=(+verilator+coverage+file+"$coverage")
  required=(--require "$coverage")
fi

cd "$build"
"$obj/Vtop" "${plusargs[@]}" > "$build/sim.log" 2>&1 || status=$?
tail -n 40 "$build/sim.log"

python3 "$root/dv/check_results.py" run-verilator "$results" "$status" \
  ${known:+--known "$known"} "${required[@]}"
