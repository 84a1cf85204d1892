#!/usr/bin/env bash
# ============================================================================
# run_factor.sh : factorization engine regressions
# ============================================================================
# Usage: run_factor.sh [BUILD_DIR]   (default build/factor under the repository)
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${1:-$root/build/factor}"
source "$here/../run_lib.sh"

# Smallest, odd-word, middle and default triangles
for bands in ${FACTOR_BANDS:-8 12 36 64}; do
  run "factor_d$bands" ino_factor_engine factor.f test_factor_engine \
    -p "$here:$root/dv/model" -G DET_BANDS="$bands"
done

finish
