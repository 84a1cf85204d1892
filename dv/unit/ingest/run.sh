#!/usr/bin/env bash
# ============================================================================
# run.sh : ingest unit tests over the tested builds
# ============================================================================
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
repo="$(cd "$here/../../.." && pwd)"
source "$here/../build_order.sh"
out="${1:-$repo/build/ingest}"
seed="${SEED:-1}"

# Builds: PIXELS IN_BANDS DET_BANDS
builds=(
  "16 24 8"
  "20 40 12"
  "36 16 8"
  "1028 9 8"
  "2048 10 8"
)

# The primitives come from rtl/prim when present, else from PRIM_DIR.
prim_dir="${PRIM_DIR:-$repo/rtl/prim}"

# Each build is named after its folder (p16_i24_d8)
names=()
for build in "${builds[@]}"; do
  read -r pixels in_bands det_bands <<<"$build"
  names+=("p${pixels}_i${in_bands}_d${det_bands}")
done
order="$(build_order ingest "${names[@]}")" || exit 2

status=0
for index in $order; do
  read -r pixels in_bands det_bands <<<"${builds[$index]}"
  dir="$out/${names[$index]}"
  mkdir -p "$dir"
  {
    echo "$repo/rtl/pkg/ino_pkg.sv"
    for f in "$prim_dir"/*_pkg.sv; do echo "$f"; done
    for f in "$prim_dir"/*.sv; do [[ "$f" == *_pkg.sv ]] || echo "$f"; done
    echo "$repo/rtl/ingest/ino_ingest_pkg.sv"
    echo "$repo/rtl/ingest/ino_table_ram.sv"
    echo "$repo/rtl/ingest/ino_row_accum.sv"
    echo "$repo/rtl/ingest/ino_ingest.sv"
  } >"$dir/files.f"
  echo "== PIXELS=$pixels IN_BANDS=$in_bands DET_BANDS=$det_bands"
  "$repo/tools/run-cocotb.sh" -b "$dir" -t ino_ingest -f "$dir/files.f" \
    -m test_ingest -p "$here" -s "$seed" \
    -G "PIXELS=$pixels" -G "IN_BANDS=$in_bands" -G "DET_BANDS=$det_bands" \
    || { status=1; first_failure ingest "${names[$index]}"; }
  if [[ -n "${STOP_AT_FAILURE:-}" && "$status" != 0 ]]; then
    exit 1
  fi
done
exit "$status"
