#!/usr/bin/env bash
# ============================================================================
# run_record.sh : record former regressions
# ============================================================================
# Usage: run_record.sh [BUILD_DIR]   (default build/record under the repository)
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${1:-$root/build/record}"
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

# Score converter
run fp32_conv ino_fp32_conv record.f test_fp32_conv

# Record former: full and partial last slots, one to eight lanes
for shape in "16 8 4" "20 12 3" "16 8 1" "24 8 8" "36 16 5" "64 64 4"; do
  read -r pixels bands lanes <<< "$shape"
  run "record_p${pixels}_d${bands}_l${lanes}" ino_record_former record.f test_record_former \
    -G PIXELS="$pixels" -G DET_BANDS="$bands" -G LANES="$lanes"
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
