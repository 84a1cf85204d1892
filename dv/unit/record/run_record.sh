#!/usr/bin/env bash
# ============================================================================
# run_record.sh : record former regressions
# ============================================================================
# Usage: run_record.sh [BUILD_DIR]   (default build/record under the repository)
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${1:-$root/build/record}"
source "$here/../run_lib.sh"

# Score converter
run fp32_conv ino_fp32_conv record.f test_fp32_conv

# Record former: full and partial last slots, one to eight lanes
for shape in "16 8 4" "20 12 3" "16 8 1" "24 8 8" "36 16 5" "64 64 4"; do
  read -r pixels bands lanes <<< "$shape"
  run "record_p${pixels}_d${bands}_l${lanes}" ino_record_former record.f test_record_former \
    -G PIXELS="$pixels" -G DET_BANDS="$bands" -G LANES="$lanes"
done

finish
