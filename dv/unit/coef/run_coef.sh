#!/usr/bin/env bash
# ============================================================================
# run_coef.sh : coefficient bank regressions
# ============================================================================
# Usage: run_coef.sh [BUILD_DIR]   (default build/coef under the repository)
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${1:-$root/build/coef}"
source "$here/../run_lib.sh"

# Global mode: smallest, odd-word and default triangles at the default
# segment count, and the smallest with one segment
for bands in 8 12 64; do
  run "coef_d$bands" ino_coef_bank coef.f test_coef_bank -G DET_BANDS="$bands"
done
run coef_d8_s1 ino_coef_bank coef.f test_coef_bank -G DET_BANDS=8 -G SEGMENTS=1

# Segmented mode: one, an odd count, the default count and the largest
for build_set in 8:1 8:3 12:4 8:8 64:2; do
  bands="${build_set%:*}"
  segments="${build_set#*:}"
  run "coef_seg_d${bands}_s$segments" ino_coef_bank coef.f test_coef_seg \
    -G DET_BANDS="$bands" -G SEGMENTS="$segments"
done

# Matched-filter fields: one, four and eight targets, global and segmented
for build_set in 8:1 12:4 8:8; do
  bands="${build_set%:*}"
  targets="${build_set#*:}"
  run "coef_d${bands}_t$targets" ino_coef_bank coef.f test_coef_bank,test_coef_filter \
    -G DET_BANDS="$bands" -G TARGETS="$targets"
done
run coef_seg_d8_s3_t4 ino_coef_bank coef.f test_coef_seg,test_coef_filter \
  -G DET_BANDS=8 -G SEGMENTS=3 -G TARGETS=4

# Upsets in all three copies must be seen. The TMR register's assertions stop
# a run at such an upset, so this build leaves them out.
run coef_d8_t4_unchecked ino_coef_bank coef.f test_coef_filter --env=COEF_ASSERTIONS_OFF=1 \
  -D SYNTHESIS -G DET_BANDS=8 -G TARGETS=4 -e triple_flips

finish
