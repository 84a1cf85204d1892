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
export PYTHONPATH="${pypath}${PYTHONPATH:+:$PYTHONPATH}"
[[ -n "$filter" ]] && export COCOTB_TEST_FILTER="$filter"

cd "$build"
status=0
poppy sim -F "$flist" --top "$top" "${params[@]}" "${defines[@]}" \
  --timescale 1ns/1ps --seed "$seed" \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)" > "$build/sim.log" 2>&1 || status=$?
tail -n 40 "$build/sim.log"

python3 - "$results" "$status" "$known" <<'PY'
import sys
import xml.etree.ElementTree as ET
path, status, known_path = sys.argv[1], int(sys.argv[2]), sys.argv[3]
known = {}
if known_path:
    with open(known_path) as handle:
        for line in handle:
            words = line.split(None, 1)
            if words and not words[0].startswith("#"):
                known[words[0]] = words[1].strip() if len(words) > 1 else ""
try:
    root = ET.parse(path).getroot()
except (OSError, ET.ParseError) as exc:
    print(f"run-cocotb: no results file ({exc})")
    sys.exit(1)
cases = list(root.iter("testcase"))
failing = [c for c in cases if c.find("failure") is not None or c.find("error") is not None]
name = lambda c: f"{c.get('classname')}.{c.get('name')}"
bad = [c for c in failing if name(c) not in known]
for case in failing:
    if name(case) in known:
        print(f"run-cocotb: known issue {name(case)}: {known[name(case)]}")
print(f"run-cocotb: {len(cases) - len(failing)} passed, {len(bad)} failed"
      + (f", {len(failing) - len(bad)} known issues" if len(failing) > len(bad) else ""))
if status != 0:
    print(f"run-cocotb: simulator exit status {status}")
sys.exit(1 if (not cases or bad or status != 0) else 0)
PY
