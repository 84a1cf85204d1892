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

# Record former: full and partial last slots, one to eight lanes, one to
# eight segments, slot counts that SEGMENTS divides and that it does not,
# and records of pixel slot s in schedule slot s + 2 (16 8 3) or s + 3
for shape in "16 8 4 4" "20 12 3 3" "16 8 1 8" "24 8 8 2" "36 16 5 3" "64 64 4 1" \
             "16 8 3 4"; do
  read -r pixels bands lanes segments <<< "$shape"
  run "record_p${pixels}_d${bands}_l${lanes}_s${segments}" ino_record_former record.f \
    test_record_former -G PIXELS="$pixels" -G DET_BANDS="$bands" -G LANES="$lanes" \
    -G SEGMENTS="$segments"
done

# Matched-filter builds: one target, four on three lanes and on one lane,
# eight on eight lanes
for shape in "16 8 4 4 1" "20 12 3 3 4" "16 8 1 8 4" "24 8 8 2 8"; do
  read -r pixels bands lanes segments targets <<< "$shape"
  run "record_p${pixels}_d${bands}_l${lanes}_s${segments}_t${targets}" ino_record_former \
    record.f test_record_former -G PIXELS="$pixels" -G DET_BANDS="$bands" \
    -G LANES="$lanes" -G SEGMENTS="$segments" -G TARGETS="$targets"
done

finish
