#!/usr/bin/env bash
# ============================================================================
# run.sh : event writer unit test
# ============================================================================
# Usage: run.sh [BUILD_DIR]   (default build/writer under the repository)
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
out="${1:-$root/build/writer}"
source "$here/../build_order.sh"

# The one build, a 16-word FIFO, named fifo16
build_order writer fifo16 > /dev/null || exit 2

status=0
INO_ROOT="$root" "$root/tools/run-cocotb.sh" -b "$out/sim" -t tb_ino_event_writer \
  -f "$here/tb.f" -m test_event_writer -p "$here" -G FIFO_WORDS=16 || status=$?
[[ $status -ne 0 ]] && first_failure writer fifo16
exit "$status"
