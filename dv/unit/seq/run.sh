#!/usr/bin/env bash
# ============================================================================
# run.sh : sequencer unit tests over the build matrix
# ============================================================================
# Usage: dv/unit/seq/run.sh [PIXELS:DET_BANDS:LANES:BLOCK_LINES:SEGMENTS ...]
# PRIM_DIR selects the primitive sources (default rtl/prim).
# Builds of 16-line blocks take only the segment field test of
# test_segments, because a window fill there is over a hundred lines. Builds
# with several run slots a line have LINE_MIN equal to the schedule, so lines
# can follow back to back, which the schedule checks of test_sequencer do not
# model. They run test_segments alone.
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
prim="$(cd "${PRIM_DIR:-$root/rtl/prim}" && pwd)"
build_root="$root/build/seq"
source "$here/../build_order.sh"

builds=("$@")
long_builds=()
run_slot_builds=()
if [[ ${#builds[@]} -eq 0 ]]; then
  builds=(16:8:4:2:1 20:12:3:3:3 36:8:7:5:4)
  long_builds=(16:8:1:16:8 20:8:2:16:8)
  run_slot_builds=(544:8:1:2:3 1100:8:1:2:8)
fi

mkdir -p "$build_root"
flist="$build_root/files.f"
{
  echo "$root/rtl/pkg/ino_pkg.sv"
  [[ -e "$prim/ino_tmr_copy.sv" ]] && echo "$prim/ino_tmr_copy.sv"
  echo "$prim/ino_tmr_reg.sv"
  echo "$root/rtl/seq/ino_seq_segments.sv"
  echo "$root/rtl/seq/ino_sequencer.sv"
  echo "$here/ino_sequencer_tb.sv"
} > "$flist"

# Every build as MODULES|FILTER|SPEC, named after its folder (p16_d8_l4_b2_s1)
entries=()
for b in "${builds[@]}"; do
  entries+=("test_sequencer,test_segments||$b")
done
for b in "${long_builds[@]}"; do
  entries+=("test_sequencer,test_segments|test_sequencer|segment_fields|$b")
done
for b in "${run_slot_builds[@]}"; do
  entries+=("test_segments||$b")
done
names=()
for entry in "${entries[@]}"; do
  IFS=: read -r pixels bands lanes block segments <<< "${entry##*|}"
  names+=("p${pixels}_d${bands}_l${lanes}_b${block}_s${segments:-1}")
done
order="$(build_order seq "${names[@]}")" || exit 2

failed=0
run_build() {
  local modules="$1" filter="$2" name="$4" pixels bands lanes block segments
  IFS=: read -r pixels bands lanes block segments <<< "$3"
  segments="${segments:-1}"
  echo "== sequencer PIXELS=$pixels DET_BANDS=$bands LANES=$lanes BLOCK_LINES=$block" \
    "SEGMENTS=$segments"
  "$root/tools/run-cocotb.sh" -b "$build_root/$name" \
    -t ino_sequencer_tb -f "$flist" -m "$modules" -p "$here" ${filter:+-e "$filter"} \
    -G "PIXELS=$pixels" -G "DET_BANDS=$bands" -G "LANES=$lanes" \
    -G "BLOCK_LINES=$block" -G "SEGMENTS=$segments" | grep -E "run-cocotb" \
    || { failed=1; first_failure seq "$name"; }
  if [[ -n "${STOP_AT_FAILURE:-}" && "$failed" != 0 ]]; then
    exit 1
  fi
}

for index in $order; do
  entry="${entries[$index]}"
  modules="${entry%%|*}"
  spec="${entry##*|}"
  filter="${entry#*|}"
  filter="${filter%|*}"
  run_build "$modules" "$filter" "$spec" "${names[$index]}"
done
exit "$failed"
