#!/usr/bin/env bash
# ============================================================================
# run.sh : signature table regressions
# ============================================================================
# Usage: run.sh [BUILD_DIR]   (default build/sig under the repository)
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${1:-$root/build/sig}"
source "$here/../run_lib.sh"

checked="host_window|commit_timing|copy_with_host|reads_every_cycle|single_upsets"
checked="$checked|double_upset|register_upsets"

# Smallest, odd word count and largest table
for build_set in 1:8 2:8 3:12 8:64; do
  targets="${build_set%:*}"
  bands="${build_set#*:}"
  run "sig_t${targets}_d$bands" ino_sig_table sig.f test_sig_table \
    -G TARGETS="$targets" -G DET_BANDS="$bands" -e "$checked"
done

# Upsets in all three copies must be seen. The TMR register's assertions
# stop a run at such an upset, so this run leaves them out.
run sig_t2_d8_triple ino_sig_table sig.f test_sig_table \
  -D SYNTHESIS -G TARGETS=2 -G DET_BANDS=8 -e triple_flip_seen

finish
