#!/usr/bin/env bash
# ============================================================================
# run_ring.sh : statistics ring tests by segment over the build matrix
# ============================================================================
# Usage: run_ring.sh [BUILD_NAME...]   (default: every build below)
# BUILD_DIR selects the output folder (default build/stats).
# PRIM_DIR selects another folder of primitives (default rtl/prim).
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
prim="${PRIM_DIR:-$root/rtl/prim}"
out="${BUILD_DIR:-$root/build/stats}"

# SLOTS and BLOCK_LINES shape the scatter traffic that the bench drives
# name      DET_BANDS WINDOW_BLOCKS SEGMENTS SLOTS BLOCK_LINES
builds="
ring_s4_d8  8         2             4        5     2
ring_s3_d12 12        3             3        5     3
ring_s8_d8  8         8             8        9     2
ring_s1_d8  8         2             1        4     2
ring_s2_d24 24        4             2        3     2
"

selected=("$@")
status=0
summary=()
while read -r name bands window segments slots lines; do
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
             ino_tmr_reg ino_edac_ram; do
      [[ -f "$prim/$f.sv" ]] && echo "$prim/$f.sv"
    done
    for f in ino_stat_ring_table ino_stat_ring_window ino_stat_ring_host ino_stat_ring; do
      echo "$root/rtl/stats/$f.sv"
    done
    echo "$here/tb_ring.sv"
  } > "$dir/files.f"
  echo "=== $name"
  if DET_BANDS=$bands WINDOW_BLOCKS=$window SEGMENTS=$segments SLOTS=$slots \
     BLOCK_LINES=$lines \
     "$root/tools/run-cocotb.sh" -b "$dir" -t tb_ring -f "$dir/files.f" \
       -m test_ring -p "$here" \
       -G DET_BANDS=$bands -G WINDOW_BLOCKS=$window -G SEGMENTS=$segments; then
    summary+=("$name: pass")
  else
    summary+=("$name: FAIL")
    status=1
  fi
done <<< "$builds"

printf '%s\n' "${summary[@]}"
exit $status
