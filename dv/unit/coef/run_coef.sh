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

# Smallest, odd-word and default triangles
for bands in 8 12 64; do
  run "coef_d$bands" ino_coef_bank coef.f test_coef_bank -G DET_BANDS="$bands"
done

finish
