#!/usr/bin/env bash
# ============================================================================
# run_factor.sh : factorization engine regressions
# ============================================================================
# run_factor.sh [BUILD_DIR]          every triangle and test, one after another
# run_factor.sh -l                   the jobs as JOB=NEEDS, largest triangle first
# run_factor.sh -x JOB [BUILD_DIR]   one job, dD.compile, dD.TEST or dD.unchecked
# run_factor.sh -s [BUILD_DIR]       results of the last jobs
# BUILD_DIR defaults to build/factor under the repository. FACTOR_BANDS
# selects the triangles and FACTOR_SPLIT those that run a process a test.
# FIRST_BUILD names a job that the full run starts with, after the compile
# that it needs. With STOP_AT_FAILURE set the full run ends at its first
# failing job.
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
source "$here/../build_order.sh"
runner="$root/tools/run-cocotb.sh"
module=test_factor_engine

mode=all
job=""
while getopts "lx:s" opt; do
  case "$opt" in
    l) mode=list ;;
    x) mode=one; job="$OPTARG" ;;
    s) mode=summary ;;
    *) echo "usage: run_factor.sh [-l | -x JOB | -s] [BUILD_DIR]" >&2; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
build="${1:-$root/build/factor}"

# Default, middle, odd-word and smallest triangles. Only the default
# triangle runs a process a test: a process start costs 4 to 6 CPU seconds,
# and the others take no longer whole than the longest top-level jobs.
bands_list="${FACTOR_BANDS:-64 36 12 8}"
split_list="${FACTOR_SPLIT:-64}"

# Tests that upset every copy of a triplicated register, which the design's
# assertions report. They run in a build of their own without assertions
# (SYNTHESIS defined), at a triangle whose work RAM stays in flops.
unchecked_tests="test_count_all_copies"
unchecked_bands="8"
mapfile -t tests < <(awk '/^@cocotb\.test/ { want = 1; next }
  want && match($0, /^async def (test_[a-z0-9_]+)/) { sub(/^async def /, ""); sub(/\(.*/, "");
  print; want = 0 }' "$here/$module.py")
[[ ${#tests[@]} -gt 0 ]] || { echo "run_factor: no test found in $module.py" >&2; exit 2; }

# SEGMENTS of each triangle, 3 at D 8 (not a power of two) and the largest
# at D 12
segments_of() {
  case "$1" in
    8) echo 3 ;;
    12) echo 8 ;;
    *) echo 4 ;;
  esac
}

job_names() {
  local bands test
  for bands in $bands_list; do
    if [[ " $unchecked_bands " == *" $bands "* ]]; then
      echo "d$bands.unchecked="
    fi
    if [[ " $split_list " != *" $bands "* ]]; then
      echo "d$bands="
      continue
    fi
    echo "d$bands.compile="
    for test in "${tests[@]}"; do
      echo "d$bands.$test=d$bands.compile"
    done
  done
}

# ============================================================================
# One job
# ============================================================================
# A split triangle is compiled once into the simulator's cache, and each
# test runs in a process of its own on it. A test whose compile failed is not
# started and fails.
run_job() {
  local name="$1" bands="${1%%.*}" rest="" status=0
  [[ "$1" == *.* ]] && rest="${1#*.}"
  local opts=(-t ino_factor_engine -f "$here/factor.f" -p "$here:$root/dv/model"
              -G DET_BANDS="${bands#d}" -G SEGMENTS="$(segments_of "${bands#d}")")
  local cache="$build/$bands/cache"
  mkdir -p "$build"
  rm -f "$build/$name.status"
  if [[ -z "$rest" ]]; then
    "$runner" -b "$build/$bands" -m "$module" "${opts[@]}" > "$build/$name.log" 2>&1 \
      || status=$?
  elif [[ "$rest" == unchecked ]]; then
    FACTOR_ASSERTIONS_OFF=1 "$runner" -b "$build/$bands/unchecked" -m "$module" -D SYNTHESIS \
      -e "^$module\\.(${unchecked_tests// /|})\$" "${opts[@]}" > "$build/$name.log" 2>&1 \
      || status=$?
  elif [[ "$rest" == compile ]]; then
    rm -rf "$cache"
    SIM_CACHE="$cache" SIM_COMPILE_ONLY=1 "$runner" -b "$build/$bands" -m "$module" \
      "${opts[@]}" > "$build/$name.log" 2>&1 || status=$?
  elif [[ "$(cat "$build/$bands.compile.status" 2>/dev/null)" != 0 ]]; then
    echo "run_factor: $bands.compile failed or did not run" > "$build/$name.log"
    status=1
  else
    SIM_CACHE="$cache" "$runner" -b "$build/$bands/$rest" -m "$module" \
      -e "^$module\\.$rest\$" "${opts[@]}" > "$build/$name.log" 2>&1 || status=$?
  fi
  echo "$status" > "$build/$name.status"
  return "$status"
}

# Wall, user and system seconds beside the log
timed_job() {
  local status=0 wall user system TIMEFORMAT="%0R %0U %0S"
  { time run_job "$1" || status=$?; } 2> "$build/$1.time"
  read -r wall user system < <(tail -n 1 "$build/$1.time")
  echo "=== factor $1: status $status, $wall s wall, $((user + system)) s CPU"
  return "$status"
}

# ============================================================================
# Results
# ============================================================================
# Every test of every triangle counts from its own log. A missing or
# unparsed log fails.
summary() {
  local passed=0 failed=0 entry name line p f
  while read -r entry; do
    name="${entry%%=*}"
    [[ "$name" == *.compile ]] && continue
    line="$(grep -E '^run-cocotb: [0-9]+ passed' "$build/$name.log" 2>/dev/null | tail -n 1)"
    if [[ -z "$line" ]]; then
      p=0
      f=1
      echo "$name: no result, see $name.log"
    else
      p="$(sed -E 's/^run-cocotb: ([0-9]+) passed, ([0-9]+) failed.*/\1/' <<< "$line")"
      f="$(sed -E 's/^run-cocotb: ([0-9]+) passed, ([0-9]+) failed.*/\2/' <<< "$line")"
      [[ "$p" == 0 && "$f" == 0 ]] && f=1
      [[ "$f" != 0 ]] && echo "$name: $f failed"
    fi
    passed=$((passed + p))
    failed=$((failed + f))
  done < <(job_names)
  echo "$passed passed, $failed failed"
  [[ $failed -eq 0 && $passed -gt 0 ]]
}

# ============================================================================
# Modes
# ============================================================================
case "$mode" in
  list)
    job_names
    ;;
  one)
    mkdir -p "$build"
    timed_job "$job"
    ;;
  summary)
    summary
    ;;
  all)
    mkdir -p "$build"
    mapfile -t entries < <(job_names)
    names=("${entries[@]%%=*}")
    order="$(build_order factor "${names[@]}")" || exit 2
    # A job that needs a compile follows it to the front
    read -r first _ <<< "$order"
    need="${entries[$first]#*=}"
    for index in "${!names[@]}"; do
      if [[ -n "$need" && "${names[$index]}" == "$need" ]]; then
        order="$index $order"
      fi
    done
    done_jobs=" "
    for index in $order; do
      [[ "$done_jobs" == *" $index "* ]] && continue
      done_jobs+="$index "
      if ! timed_job "${names[$index]}"; then
        first_failure factor "${names[$index]}"
        [[ -n "${STOP_AT_FAILURE:-}" ]] && exit 1
      fi
    done
    summary
    ;;
esac
