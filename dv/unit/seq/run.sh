#!/usr/bin/env bash
# ============================================================================
# run.sh : sequencer unit tests over the build matrix
# ============================================================================
# Usage: dv/unit/seq/run.sh [PIXELS:DET_BANDS:LANES:BLOCK_LINES ...]
# PRIM_DIR selects the primitive sources (default rtl/prim).
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
prim="$(cd "${PRIM_DIR:-$root/rtl/prim}" && pwd)"
build_root="$root/build/seq"

builds=("$@")
if [[ ${#builds[@]} -eq 0 ]]; then
  builds=(16:8:4:2 20:12:3:3 36:8:7:5 16:8:1:16)
fi

mkdir -p "$build_root"
flist="$build_root/files.f"
{
  echo "$root/rtl/pkg/ino_pkg.sv"
  [[ -e "$prim/ino_tmr_copy.sv" ]] && echo "$prim/ino_tmr_copy.sv"
  echo "$prim/ino_tmr_reg.sv"
  echo "$root/rtl/seq/ino_sequencer.sv"
  echo "$here/ino_sequencer_tb.sv"
} > "$flist"

failed=0
for b in "${builds[@]}"; do
  IFS=: read -r pixels bands lanes block <<< "$b"
  echo "== sequencer PIXELS=$pixels DET_BANDS=$bands LANES=$lanes BLOCK_LINES=$block"
  "$root/tools/run-cocotb.sh" -b "$build_root/p${pixels}_d${bands}_l${lanes}_b${block}" \
    -t ino_sequencer_tb -f "$flist" -m test_sequencer -p "$here" \
    -G "PIXELS=$pixels" -G "DET_BANDS=$bands" -G "LANES=$lanes" \
    -G "BLOCK_LINES=$block" | grep -E "run-cocotb" || failed=1
done
exit "$failed"
