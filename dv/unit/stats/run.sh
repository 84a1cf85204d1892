#!/usr/bin/env bash
# ============================================================================
# run.sh : scatter and ring unit tests over the build matrix
# ============================================================================
# Usage: run.sh [-u stats|ring|scatter]... [BUILD_NAME...]
# Runs the builds named, or every build of the benches given with -u, or
# every build below.
# BUILD_DIR selects the output folder (default build/stats).
# PRIM_DIR selects another folder of primitives (default rtl/prim).
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
prim="${PRIM_DIR:-$root/rtl/prim}"
out="${BUILD_DIR:-$root/build/stats}"
source "$here/../build_order.sh"

# ============================================================================
# Builds
# ============================================================================
# Every setting reaches the tests through the environment, and those that
# the bench takes as parameters reach it too. On the ring bench, SLOTS and
# BLOCK_LINES shape the scatter traffic that the test drives. SLOTS of the
# scatter builds is 16, 7, 10, 14 and 9, so only the first divides by
# SEGMENTS.
builds="
stats   d8_l1        PIXELS=16 DET_BANDS=8  LANES=1 BLOCK_LINES=2 WINDOW_BLOCKS=2
stats   d8_l3        PIXELS=20 DET_BANDS=8  LANES=3 BLOCK_LINES=2 WINDOW_BLOCKS=3
stats   d24_l7       PIXELS=32 DET_BANDS=24 LANES=7 BLOCK_LINES=3 WINDOW_BLOCKS=2
stats   d24_l8       PIXELS=24 DET_BANDS=24 LANES=8 BLOCK_LINES=2 WINDOW_BLOCKS=4
stats   d64_l8       PIXELS=8  DET_BANDS=64 LANES=8 BLOCK_LINES=2 WINDOW_BLOCKS=2
stats   d64_l3       PIXELS=8  DET_BANDS=64 LANES=3 BLOCK_LINES=2 WINDOW_BLOCKS=2
scatter s1_bl2       PIXELS=16 DET_BANDS=8  LANES=1 BLOCK_LINES=2 SEGMENTS=1
scatter s3_bl3       PIXELS=20 DET_BANDS=8  LANES=3 BLOCK_LINES=3 SEGMENTS=3
scatter s3_bl2       PIXELS=20 DET_BANDS=8  LANES=2 BLOCK_LINES=2 SEGMENTS=3
scatter s4_bl8       PIXELS=28 DET_BANDS=8  LANES=2 BLOCK_LINES=8 SEGMENTS=4
scatter s4_bl3       PIXELS=36 DET_BANDS=12 LANES=4 BLOCK_LINES=3 SEGMENTS=4
ring    ring_s4_d8   DET_BANDS=8  WINDOW_BLOCKS=2 SEGMENTS=4 SLOTS=5 BLOCK_LINES=2
ring    ring_s3_d12  DET_BANDS=12 WINDOW_BLOCKS=3 SEGMENTS=3 SLOTS=5 BLOCK_LINES=3
ring    ring_s8_d8   DET_BANDS=8  WINDOW_BLOCKS=8 SEGMENTS=8 SLOTS=9 BLOCK_LINES=2
ring    ring_s1_d8   DET_BANDS=8  WINDOW_BLOCKS=2 SEGMENTS=1 SLOTS=4 BLOCK_LINES=2
ring    ring_s2_d24  DET_BANDS=24 WINDOW_BLOCKS=4 SEGMENTS=2 SLOTS=3 BLOCK_LINES=2
"

# Parameters of each bench
declare -A bench_params=(
  [stats]="PIXELS DET_BANDS LANES BLOCK_LINES WINDOW_BLOCKS"
  [scatter]="PIXELS DET_BANDS LANES BLOCK_LINES SEGMENTS"
  [ring]="DET_BANDS WINDOW_BLOCKS SEGMENTS"
)

# Sources of each bench, after the package
declare -A bench_prims=(
  [stats]="ino_ram_pkg ino_secded_pkg ino_secded_enc ino_secded_dec ino_ram_macro
           ino_ram_sp ino_scrub_walker ino_tmr_copy ino_tmr_reg ino_mul ino_edac_ram"
  [scatter]="ino_tmr_copy ino_tmr_reg ino_mul"
  [ring]="ino_ram_pkg ino_secded_pkg ino_secded_enc ino_secded_dec ino_ram_macro
          ino_ram_sp ino_scrub_walker ino_tmr_copy ino_tmr_reg ino_edac_ram"
)
declare -A bench_units=(
  [stats]="ino_scatter_lane ino_scatter_accum ino_stat_ring_table ino_stat_ring_window
           ino_stat_ring_host ino_stat_ring"
  [scatter]="ino_scatter_lane ino_scatter_accum"
  [ring]="ino_stat_ring_table ino_stat_ring_window ino_stat_ring_host ino_stat_ring"
)
declare -A bench_files=(
  [stats]="tb_seg_model tb_stats"
  [scatter]="tb_seg_model tb_stats"
  [ring]="tb_stats"
)

# ============================================================================
# Selection
# ============================================================================
benches=()
while getopts "u:" opt; do
  case "$opt" in
    u)
      [[ -n "${bench_params[$OPTARG]:-}" ]] || { echo "run.sh: no bench $OPTARG" >&2; exit 2; }
      benches+=("$OPTARG") ;;
    *) echo "run.sh: bad option" >&2; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
selected=("$@")

chosen() {
  local bench=$1 name=$2
  if ((${#selected[@]})); then
    [[ " ${selected[*]} " == *" $name "* ]]
  elif ((${#benches[@]})); then
    [[ " ${benches[*]} " == *" $bench "* ]]
  fi
}

chosen_lines=()
names=()
while read -r bench name settings; do
  [[ -z "$bench" ]] && continue
  chosen "$bench" "$name" || continue
  chosen_lines+=("$bench $name $settings")
  names+=("$name")
done <<< "$builds"
((${#names[@]})) || { echo "run.sh: no build selected" >&2; exit 2; }
order="$(build_order stats "${names[@]}")" || exit 2

# ============================================================================
# Runs
# ============================================================================
status=0
summary=()
for index in $order; do
  read -r bench name settings <<< "${chosen_lines[$index]}"
  dir="$out/$name"
  mkdir -p "$dir"
  {
    echo "$root/rtl/pkg/ino_pkg.sv"
    for f in ${bench_prims[$bench]}; do
      [[ -f "$prim/$f.sv" ]] && echo "$prim/$f.sv"
    done
    for f in ${bench_units[$bench]}; do
      echo "$root/rtl/stats/$f.sv"
    done
    for f in ${bench_files[$bench]}; do
      echo "$here/$f.sv"
    done
  } > "$dir/files.f"
  # The scatter and ring benches are the statistics bench without the other unit
  case $bench in
    scatter) params=("-G" "RING=0") ;;
    ring) params=("-G" "SCATTER=0") ;;
    *) params=() ;;
  esac
  for setting in $settings; do
    if [[ " ${bench_params[$bench]} " == *" ${setting%%=*} "* ]]; then
      params+=("-G" "$setting")
    fi
  done
  echo "=== $name"
  # shellcheck disable=SC2086
  if env $settings "$root/tools/run-cocotb.sh" -b "$dir" -t tb_stats -f "$dir/files.f" \
       -m "test_$bench" -p "$here" "${params[@]}"; then
    summary+=("$name: pass")
  else
    summary+=("$name: FAIL")
    status=1
    first_failure stats "$name"
    [[ -n "${STOP_AT_FAILURE:-}" ]] && break
  fi
done

((${#summary[@]})) || { echo "run.sh: no build selected" >&2; exit 2; }
printf '%s\n' "${summary[@]}"
exit $status
