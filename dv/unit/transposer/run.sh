#!/usr/bin/env bash
# ============================================================================
# run.sh : transposer unit tests over the build matrix
# ============================================================================
# Usage: dv/unit/transposer/run.sh [PIXELS:DET_BANDS:LANES ...]
# PRIM_DIR selects the primitive sources (default rtl/prim).
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
prim="$(cd "${PRIM_DIR:-$root/rtl/prim}" && pwd)"
build_root="$root/build/transposer"
source "$here/../build_order.sh"

builds=("$@")
if [[ ${#builds[@]} -eq 0 ]]; then
  builds=(16:8:1 20:12:1 20:8:2 36:12:3 16:8:3 16:8:4 20:12:5
          36:8:6 16:12:7 36:8:7 20:8:8 36:12:8)
fi

mkdir -p "$build_root"
flist="$build_root/files.f"
{
  echo "$root/rtl/pkg/ino_pkg.sv"
  for f in "$prim"/*pkg.sv; do [[ -e "$f" ]] && echo "$f"; done
  for f in "$prim"/*.sv; do [[ "$f" == *pkg.sv ]] || echo "$f"; done
  echo "$root/rtl/seq/ino_seq_segments.sv"
  echo "$root/rtl/seq/ino_sequencer.sv"
  echo "$root/rtl/transposer/ino_transposer.sv"
  echo "$here/ino_transposer_tb.sv"
} > "$flist"

# Each build is named after its folder (p16_d8_l1)
names=()
for b in "${builds[@]}"; do
  IFS=: read -r pixels bands lanes <<< "$b"
  names+=("p${pixels}_d${bands}_l${lanes}")
done
order="$(build_order transposer "${names[@]}")" || exit 2

failed=0
for index in $order; do
  IFS=: read -r pixels bands lanes <<< "${builds[$index]}"
  echo "== transposer PIXELS=$pixels DET_BANDS=$bands LANES=$lanes"
  "$root/tools/run-cocotb.sh" -b "$build_root/${names[$index]}" \
    -t ino_transposer_tb -f "$flist" -m test_transposer \
    -p "$here:$root/dv/unit/seq" \
    -G "PIXELS=$pixels" -G "DET_BANDS=$bands" -G "LANES=$lanes" \
    | grep -E "run-cocotb|FAIL|Error|error" || { failed=1; first_failure transposer "${names[$index]}"; }
  if [[ -n "${STOP_AT_FAILURE:-}" && "$failed" != 0 ]]; then
    exit 1
  fi
done
exit "$failed"
