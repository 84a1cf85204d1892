#!/usr/bin/env bash
# ============================================================================
# run_coef.sh : coefficient bank regressions
# ============================================================================
# Usage: run_coef.sh [BUILD_DIR]   (default build/coef under the repository)
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${1:-$root/build/coef}"
runner="$root/tools/run-cocotb.sh"
passed=0
failed=0

# run NAME TOP FILELIST MODULE [runner options]
run() {
  local name="$1" top="$2" flist="$3" module="$4"
  shift 4
  local log="$build/$name.log"
  mkdir -p "$build"
  "$runner" -b "$build/$name" -t "$top" -f "$here/$flist" -m "$module" -p "$here" "$@" \
    > "$log" 2>&1
  local line p f
  line="$(grep -E '^run-cocotb: [0-9]+ passed' "$log" | tail -n 1)"
  if [[ -z "$line" ]]; then
    p=0
    f=1
  else
    p="$(sed -E 's/^run-cocotb: ([0-9]+) passed, ([0-9]+) failed/\1/' <<< "$line")"
    f="$(sed -E 's/^run-cocotb: ([0-9]+) passed, ([0-9]+) failed/\2/' <<< "$line")"
  fi
  passed=$((passed + p))
  failed=$((failed + f))
  printf '%-24s %3d passed, %3d failed\n' "$name" "$p" "$f"
}

# Smallest, odd-word and default triangles
for bands in 8 12 64; do
  run "coef_d$bands" ino_coef_bank coef.f test_coef_bank -G DET_BANDS="$bands"
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
