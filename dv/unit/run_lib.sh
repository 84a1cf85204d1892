#!/usr/bin/env bash
# ============================================================================
# run_lib.sh : shared build loop of the unit regression scripts
# ============================================================================
# Sourced by a unit script that sets here, root and build. Each run call
# queues one cocotb build, and finish runs the queue, adds the counts,
# prints the total and sets the exit status. With STOP_AT_FAILURE set, the
# first failing build ends the script, as the mutant runs want. FIRST_BUILD
# (see build_order.sh) moves one build to the front of the queue.

source "$(dirname "${BASH_SOURCE[0]}")/build_order.sh"

runner="$root/tools/run-cocotb.sh"
unit="$(basename "$here")"
passed=0
failed=0
queue=()
queue_names=()

# run NAME TOP FILELIST MODULE [--env=NAME=VALUE]... [runner options]
# The --env words set the environment of that build's run alone, because the
# builds run later from the queue.
run() {
  queue_names+=("$1")
  queue+=("$(printf '%q ' "$@")")
}

run_build() {
  local name="$1" top="$2" flist="$3" module="$4"
  shift 4
  local log="$build/$name.log"
  local line p f
  local settings=()
  while [[ "${1:-}" == --env=* ]]; do
    settings+=("${1#--env=}")
    shift
  done
  mkdir -p "$build"
  env "${settings[@]}" "$runner" -b "$build/$name" -t "$top" -f "$here/$flist" -m "$module" \
    -p "$here" "$@" > "$log" 2>&1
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
  [[ $f -ne 0 ]] && first_failure "$unit" "$name"
  if [[ -n "${STOP_AT_FAILURE:-}" && $f -ne 0 ]]; then
    total
    exit 1
  fi
}

finish() {
  local order index
  order="$(build_order "$unit" "${queue_names[@]}")" || exit 2
  for index in $order; do
    eval "run_build ${queue[$index]}"
  done
  total
}

total() {
  echo "$passed passed, $failed failed"
  [[ $failed -eq 0 && $passed -gt 0 ]]
}
