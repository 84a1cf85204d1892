#!/usr/bin/env bash
# ============================================================================
# gl.sh : cocotb runs of a synthesized netlist on Poppy
# ============================================================================
# Usage: gl.sh -b BUILD_DIR -n NETLIST -l GATE_LEVEL_LIST -c CELL_MODEL_DIR
#              -m TEST_MODULES -e TESTCASE_FILTER -B INO_BUILD [-p PYTHONPATH]
#              [-k KNOWN_ISSUES]
# The netlist runs with the kit's cell models and without their specify
# blocks, so every register and macro word starts unknown.
set -uo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
build=""; netlist=""; list=""; cells=""; modules=""; filter=""; ino_build=""
pypath=""; known=""
while getopts "b:n:l:c:m:e:B:p:k:" opt; do
  case "$opt" in
    b) build="$OPTARG" ;;
    n) netlist="$OPTARG" ;;
    l) list="$OPTARG" ;;
    c) cells="$OPTARG" ;;
    m) modules="$OPTARG" ;;
    e) filter="$OPTARG" ;;
    B) ino_build="$OPTARG" ;;
    p) pypath="$OPTARG" ;;
    k) known="$OPTARG" ;;
    *) echo "gl: bad option" >&2; exit 2 ;;
  esac
done
[[ -n "$build" && -n "$netlist" && -n "$list" && -n "$cells" && -n "$modules" \
   && -n "$filter" && -n "$ino_build" ]] || {
  echo "gl: -b, -n, -l, -c, -m, -e and -B are required" >&2; exit 2; }

fail() { echo "gl: $*" >&2; exit 1; }

[[ -f "$netlist" ]] || fail "no netlist $netlist"
[[ -f "$list" ]] || fail "no file list $list"
models=("$cells"/*_RVT_*.v "$cells"/empty.v)
for model in "${models[@]}"; do
  [[ -f "$model" ]] || fail "no cell model $model"
done

# ============================================================================
# File list
# ============================================================================
mkdir -p "$build"
build="$(cd "$build" && pwd)"
list="$(cd "$(dirname "$list")" && pwd)/$(basename "$list")"
{
  echo "-nospecify"
  echo "-F $list"
  echo "$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")"
  printf '%s\n' "${models[@]}"
} > "$build/gl.f"

# ============================================================================
# Run
# ============================================================================
start=$(date +%s)
INO_BUILD="$ino_build" "$here/run-cocotb.sh" -b "$build" -t ino_rxd_tb -f "$build/gl.f" \
  -m "$modules" -e "$filter" -D INO_GATE_LEVEL ${pypath:+-p "$pypath"} \
  ${known:+-k "$known"}
status=$?
echo "gl: $modules ($filter): $(( $(date +%s) - start )) s, exit $status"
exit $status
