#!/usr/bin/env bash
# ============================================================================
# run_lib.sh : shared build loop of the unit regression scripts
# ============================================================================
# Sourced by a unit script that sets here, root and build. Each run call
# runs one cocotb build and adds its counts; finish prints the total and
# sets the exit status. With STOP_AT_FAILURE set, the first failing build
# ends the script, as the mutant runs want.

runner="$root/tools/run-cocotb.sh"
passed=0
failed=0

# run NAME TOP FILELIST MODULE [runner options]
run() {
  local name="$1" top="$2" flist="$3" module="$4"
  shift 4
  local log="$build/$name.log"
  local line p f
  mkdir -p "$build"
  "$runner" -b "$build/$name" -t "$top" -f "$here/$flist" -m "$module" -p "$here" "$@" \
    > "$log" 2>&1
  line="$(grep -E '^run-cocotb: [0-9]+ passed' "$log" | tail -n 1)"
  if [[ -z "$line" ]]; then
    p=0
    f=1
  else
    p="$(sed -E 's/^run-cocotb: ([0-9]+) passed, ([0-9]+) failed.*/\1/' <<< "$line")"
    f="$(sed -E 's/^run-cocotb: ([0-9]+) passed, ([0-9]+) failed.*/\2/' <<< "$line")"
  fi
  passed=$((passed + p))
  failed=$((failed + f))
  printf '%-24s %3d passed, %3d failed\n' "$name" "$p" "$f"
  if [[ -n "${STOP_AT_FAILURE:-}" && $f -ne 0 ]]; then
    finish
    exit 1
  fi
}

finish() {
  echo "$passed passed, $failed failed"
  [[ $failed -eq 0 && $passed -gt 0 ]]
}
