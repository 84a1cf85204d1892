#!/usr/bin/env bash
# ============================================================================
# run.sh : register file unit tests over segment counts
# ============================================================================
# Usage: dv/unit/regs/run.sh [PIXELS:IN_BANDS:DET_BANDS:LANES:BLOCK_LINES:WINDOW_BLOCKS:SEGMENTS[:TARGETS] ...]
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build_root="$root/build/regs"
source "$here/../build_order.sh"

# Every build is legal at the top level: SEGMENTS is at most the slot count
# and BLOCK_LINES x RUNS_PER_LINE (3 run slots a line in the last build)
builds=("$@")
if [[ ${#builds[@]} -eq 0 ]]; then
  builds=(20:13:12:3:3:3:3 20:13:12:3:3:3:1 1024:256:64:4:8:8:4 1024:16:8:1:4:2:8
          20:13:12:3:3:3:3:4 20:13:12:3:3:3:1:1 1024:256:64:4:8:8:4:8)
fi

# Each build is named after its folder (p20_d12_l3_s3)
names=()
for b in "${builds[@]}"; do
  IFS=: read -r pixels in_bands bands lanes block window segments targets <<< "$b"
  name="p${pixels}_d${bands}_l${lanes}_s${segments}"
  [[ "${targets:-0}" != 0 ]] && name="${name}_t${targets}"
  names+=("$name")
done
order="$(build_order regs "${names[@]}")" || exit 2

failed=0
for index in $order; do
  IFS=: read -r pixels in_bands bands lanes block window segments targets <<< "${builds[$index]}"
  targets="${targets:-0}"
  echo "== register file PIXELS=$pixels IN_BANDS=$in_bands DET_BANDS=$bands LANES=$lanes" \
    "BLOCK_LINES=$block WINDOW_BLOCKS=$window SEGMENTS=$segments TARGETS=$targets"
  modules=test_regs,test_port_upsets
  [[ "$targets" != 0 ]] && modules=test_regs,test_regs_mf,test_port_upsets
  INO_ROOT="$root" "$root/tools/run-cocotb.sh" \
    -b "$build_root/${names[$index]}" \
    -t tb_ino_regs -f "$here/tb.f" -m "$modules" -p "$here" \
    -G "PIXELS=$pixels" -G "IN_BANDS=$in_bands" -G "DET_BANDS=$bands" -G "LANES=$lanes" \
    -G "BLOCK_LINES=$block" -G "WINDOW_BLOCKS=$window" -G "SEGMENTS=$segments" \
    -G "TARGETS=$targets" \
    | grep -E "run-cocotb" || { failed=1; first_failure regs "${names[$index]}"; }
  if [[ -n "${STOP_AT_FAILURE:-}" && "$failed" != 0 ]]; then
    exit 1
  fi
done
exit "$failed"
