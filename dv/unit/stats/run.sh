#!/usr/bin/env bash
# ============================================================================
# run.sh : scatter and ring unit tests over the build matrix
# ============================================================================
# Usage: run.sh [BUILD_NAME...]   (default: every build below, run_scatter.sh and run_ring.sh)
# BUILD_DIR selects the output folder (default build/stats).
# PRIM_DIR selects another folder of primitives (default rtl/prim).
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
prim="${PRIM_DIR:-$root/rtl/prim}"
out="${BUILD_DIR:-$root/build/stats}"

# name      PIXELS DET_BANDS LANES BLOCK_LINES WINDOW_BLOCKS
builds="
d8_l1       16     8         1     2           2
d8_l3       20     8         3     2           3
d24_l7      32     24        7     3           2
d24_l8      24     24        8     2           4
d64_l8      8      64        8     2           2
d64_l3      8      64        3     2           2
"

selected=("$@")
status=0
summary=()
while read -r name pixels bands lanes lines window; do
  [[ -z "$name" ]] && continue
  if ((${#selected[@]})) && [[ ! " ${selected[*]} " == *" $name "* ]]; then
    continue
  fi
  dir="$out/$name"
  mkdir -p "$dir"
  {
    echo "$root/rtl/pkg/ino_pkg.sv"
    for f in ino_ram_pkg ino_secded_pkg ino_secded_enc ino_secded_dec \
             ino_ram_macro ino_ram_sp ino_scrub_walker ino_tmr_copy \
             ino_tmr_reg ino_mul ino_edac_ram; do
      [[ -f "$prim/$f.sv" ]] && echo "$prim/$f.sv"
    done
    for f in ino_scatter_lane ino_scatter_accum ino_stat_ring_table ino_stat_ring_window \
             ino_stat_ring_host ino_stat_ring; do
      echo "$root/rtl/stats/$f.sv"
    done
    echo "$here/tb_seg_model.sv"
    echo "$here/tb_stats.sv"
  } > "$dir/files.f"
  echo "=== $name"
  if PIXELS=$pixels DET_BANDS=$bands LANES=$lanes BLOCK_LINES=$lines WINDOW_BLOCKS=$window \
     "$root/tools/run-cocotb.sh" -b "$dir" -t tb_stats -f "$dir/files.f" \
       -m test_stats -p "$here" \
       -G PIXELS=$pixels -G DET_BANDS=$bands -G LANES=$lanes \
       -G BLOCK_LINES=$lines -G WINDOW_BLOCKS=$window; then
    summary+=("$name: pass")
  else
    summary+=("$name: FAIL")
    status=1
  fi
done <<< "$builds"

# Scatter accumulator alone, at its segment builds
if ((${#selected[@]} == 0)); then
  if BUILD_DIR="$out/scatter" "$here/run_scatter.sh"; then
    summary+=("scatter: pass")
  else
    summary+=("scatter: FAIL")
    status=1
  fi
fi

# Ring by segment, on a bench of its own
ring_selected=()
for name in "${selected[@]}"; do
  [[ "$name" == ring_* ]] && ring_selected+=("$name")
done
if ! ((${#selected[@]})) || ((${#ring_selected[@]})); then
  if "$here/run_ring.sh" "${ring_selected[@]}"; then
    summary+=("ring: pass")
  else
    summary+=("ring: FAIL")
    status=1
  fi
fi

printf '%s\n' "${summary[@]}"
exit $status
