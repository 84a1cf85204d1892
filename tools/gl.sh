#!/usr/bin/env bash
# ============================================================================
# gl.sh : cocotb runs of a synthesized netlist on Poppy
# ============================================================================
# Usage: gl.sh -b BUILD_DIR -n NETLIST -l GATE_LEVEL_LIST
#              (-c CELL_MODEL_DIR | -M CELL_MODEL_FILE)
#              -m TEST_MODULES -e TESTCASE_FILTER -B INO_BUILD [-p PYTHONPATH]
#              [-k KNOWN_ISSUES]
# The netlist runs with the kit's cell models (-c) without their specify
# blocks, or with the models that gl_cells.py writes from Liberty (-M).
# Every register and macro word starts unknown in both.
set -uo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
build=""; netlist=""; list=""; cells=""; model_file=""; modules=""; filter=""
ino_build=""; pypath=""; known=""
while getopts "b:n:l:c:M:m:e:B:p:k:" opt; do
  case "$opt" in
    b) build="$OPTARG" ;;
    n) netlist="$OPTARG" ;;
    l) list="$OPTARG" ;;
    c) cells="$OPTARG" ;;
    M) model_file="$OPTARG" ;;
    m) modules="$OPTARG" ;;
    e) filter="$OPTARG" ;;
    B) ino_build="$OPTARG" ;;
    p) pypath="$OPTARG" ;;
    k) known="$OPTARG" ;;
    *) echo "gl: bad option" >&2; exit 2 ;;
  esac
done
[[ -n "$build" && -n "$netlist" && -n "$list" && -n "$modules" \
   && -n "$filter" && -n "$ino_build" ]] || {
  echo "gl: -b, -n, -l, -m, -e and -B are required" >&2; exit 2; }
[[ -n "$cells" && -z "$model_file" || -z "$cells" && -n "$model_file" ]] || {
  echo "gl: exactly one of -c and -M is required" >&2; exit 2; }

fail() { echo "gl: $*" >&2; exit 1; }

[[ -f "$netlist" ]] || fail "no netlist $netlist"
[[ -f "$list" ]] || fail "no file list $list"
model_kind="kit"
if [[ -n "$cells" ]]; then
  models=("$cells"/*_RVT_*.v "$cells"/empty.v)
else
  model_kind="Liberty"
  models=("$(cd "$(dirname "$model_file")" && pwd)/$(basename "$model_file")")
fi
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
echo "gl: $modules ($filter), $model_kind cell models: $(( $(date +%s) - start )) s, exit $status"
exit $status
