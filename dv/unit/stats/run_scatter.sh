#!/usr/bin/env bash
# ============================================================================
# run_scatter.sh : scatter accumulator tests over segment builds
# ============================================================================
# Usage: run_scatter.sh [BUILD_NAME...]   (default: every build below)
# BUILD_DIR selects the output folder (default build/scatter).
# PRIM_DIR selects another folder of primitives (default rtl/prim).
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
prim="${PRIM_DIR:-$root/rtl/prim}"
out="${BUILD_DIR:-$root/build/scatter}"

# SLOTS is 16, 7, 10, 14 and 9, so only the first divides by SEGMENTS
# name      PIXELS DET_BANDS LANES BLOCK_LINES SEGMENTS
builds="
s1_bl2      16     8         1     2           1
s3_bl3      20     8         3     3           3
s3_bl2      20     8         2     2           3
s4_bl8      28     8         2     8           4
s4_bl3      36     12        4     3           4
"

selected=("$@")
status=0
summary=()
while read -r name pixels bands lanes lines segments; do
  [[ -z "$name" ]] && continue
  if ((${#selected[@]})) && [[ ! " ${selected[*]} " == *" $name "* ]]; then
    continue
  fi
  dir="$out/$name"
  mkdir -p "$dir"
  {
    echo "$root/rtl/pkg/ino_pkg.sv"
    for f in ino_tmr_copy ino_tmr_reg ino_mul; do
      echo "$prim/$f.sv"
    done
    echo "$root/rtl/stats/ino_scatter_lane.sv"
    echo "$root/rtl/stats/ino_scatter_accum.sv"
    echo "$here/tb_seg_model.sv"
    echo "$here/tb_scatter.sv"
  } > "$dir/files.f"
  echo "=== $name"
  if PIXELS=$pixels DET_BANDS=$bands LANES=$lanes BLOCK_LINES=$lines SEGMENTS=$segments \
     "$root/tools/run-cocotb.sh" -b "$dir" -t tb_scatter -f "$dir/files.f" \
       -m test_scatter -p "$here" \
       -G PIXELS=$pixels -G DET_BANDS=$bands -G LANES=$lanes \
       -G BLOCK_LINES=$lines -G SEGMENTS=$segments; then
    summary+=("$name: pass")
  else
    summary+=("$name: FAIL")
    status=1
  fi
done <<< "$builds"

printf '%s\n' "${summary[@]}"
exit $status
