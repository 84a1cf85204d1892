#!/usr/bin/env bash
# ============================================================================
# run_top.sh : top-level cocotb suite over the tested builds
# ============================================================================
# run_top.sh [-j JOBS] [BUILD...]   run the builds, JOBS processes at a time
# run_top.sh -l [BUILD...]          list the jobs, longest first, as JOB=NEEDS
# run_top.sh -x JOB                 run one job of the list
# run_top.sh -s [BUILD...]          results of the builds' last runs
# run_top.sh -n                     names of the long builds
# run_top.sh -o                     names of the builds run outside CI
# run_top.sh -c                     check the covered and spare lists against the builds
# No build names selects every build but default and the long builds, whose
# names end in _long: single runs too long for CI, run by make test-top-long.
# The builds of outside_ci below are left out the same way and run on the
# simulator by make test-top-extra.
# The builds named in TOP_VERILATOR_BUILDS (the long builds unless set) run on
# Verilator without coverage, and every other build runs on the simulator.
# With TOP_COVERED naming a covered list, a test that a coverage run runs at
# the same parameters is not run again, and the summary takes the result of
# that coverage run. With -c, TOP_SPARE names the coverage runs left out of
# CI, each of which must be run here by one build.
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
out="${BUILD_DIR:-$root/build/dv}"
flist="${TB_FILELIST:-$root/dv/tb/tb.f}"
seconds_seed="$here/top_seconds.txt"
covered_file="${TOP_COVERED:-}"

jobs=1
mode=run
job=""
while getopts "j:lx:snco" opt; do
  case "$opt" in
    j) jobs="$OPTARG" ;;
    l) mode=list ;;
    x) mode=one; job="$OPTARG" ;;
    s) mode=summary ;;
    n) mode=long ;;
    c) mode=check ;;
    o) mode=outside ;;
    *) echo "usage: run_top.sh [-j JOBS | -l | -x JOB | -s | -n | -c | -o] [BUILD...]" >&2; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
wanted=("$@")

# ============================================================================
# Builds
# ============================================================================
# name  modules  PIXELS IN_BANDS DET_BANDS LANES BLOCK_LINES WINDOW_BLOCKS FIFO_WORDS SEGMENTS  filter
# The range builds come first because they run longest.
runs=(
  "range_d64    test_range                                     16   64  64  1  2  2  256  2  test_window_fill(_onboard)?$"
  "range_mid    test_range                                   1028   40  36  7  2  2  256  2  test_window_fill(_onboard)?$"
  "range_bl16   test_range                                     24   12   8  5 16  2  256  4  test_window_fill(_onboard)?$"
  "range_wb8    test_range,test_walker                         24   16   8  6  2  8  256  2  test_(window_fill|window_fill_onboard|walker_sweep_period)$"
  "range_bl16_faults test_top,test_review                      24   12   8  5 16  2  256  4  test_(single_bit_upsets|double_bit_\w+|reset_mid_traffic|reset_first_cycle|axi_backpressure|axi_random_backpressure)$"
  "range_wb8_faults  test_top,test_review                      24   16   8  6  2  8  256  2  test_(single_bit_upsets|double_bit_\w+|reset_mid_traffic|reset_first_cycle|axi_backpressure|axi_random_backpressure)$"
  "range_p2048  test_range                                   2048    8   8  8  2  2  256  2  test_window_fill(_onboard)?$"
  "range_seg1   test_segments                                  16    8   8  1  2  2  256  1  test_segmented_window_fill$"
  "range_seg8   test_segments                                  32    8   8  4  8  2  256  8  test_segmented_window_fill$"
  "walker_d36   test_walker                                    64   40  36  1  2  2  256  2  test_walker_sweep_period$"
  "target_d64   test_factor_top                                16   64  64  1  2  2  256  2  test_factor_targets$"
  "target_d36   test_factor_top                                16   40  36  1  2  2  256  2  test_factor_targets$"
  "small_up   test_top,test_walker,test_midline   16   12   8  2  2  2  256  2  test_(window_statistics|single_bit_upsets|uniform_scene|double_bit_\w+|walker_sweep_period|midline_\w+)$"
  "small_l2   test_top               16   12   8  2  2  2  256  2  \.test_(?!full_output_ring|window_statistics|single_bit_upsets|uniform_scene|double_bit_)"
  "review     test_review            16   12   8  2  2  2  256  2  \.test_(?!axi_random_backpressure)"
  "tmr        test_tmr_upsets        16   12   8  2  2  2  256  2  test_tmr_\w+$"
  "odd        test_top,test_walker,test_corners,test_midline,test_segments   20   13  12  3  3  3  256  3  test_(host_end_to_end|window_statistics|double_bit_transposer|ram_inventory|walker_sweep_period|bandmap_commit_just_before_first_beat|midline_\w+|segmented_window_fill)$"
  "lanes3     test_top               24   16   8  3  2  2  256  2  test_(host_end_to_end|window_statistics|ram_inventory)$"
  "lanes8     test_top,test_review   32   16   8  8  2  2  256  2  test_(host_end_to_end|no_statistics|double_bit_w_bank|ram_inventory|axi_random_backpressure)$"
  "lanes1     test_top,test_segments 16    8   8  1  2  2  256  2  test_(host_end_to_end|no_statistics|ram_inventory|segmented_window_fill)$"
  "lanes7     test_top,test_walker   28   16   8  7  2  2  256  2  test_(host_end_to_end|window_statistics|ram_inventory|walker_sweep_period)$"
  "ring_f16   test_top               32    8   8  4  2  2   16  2  test_full_output_ring"
  "factor_a   test_factor_top        16   16   8  4  2  2  256  2  test_(onboard_window_fill|pivot_failure_midstream|uniform_from_start|ring_error_at_swap|ring_error_restart_then_abort|double_bit_work_ram)$"
  "factor_b   test_factor_top        16   16   8  4  2  2  256  2  \.test_(?!(onboard_window_fill|pivot_failure_midstream|uniform_from_start|ring_error_at_swap|ring_error_restart_then_abort|double_bit_work_ram)$)\w+$"
  "outcomes   test_outcomes          16   16   8  4  2  2  256  2  test_outcome_\w+$"
  "once       test_outcomes          16   16   8  4  2  2  256  2  test_report_once_\w+$"
  "factor_odd test_factor_top        20   13  12  3  3  3  256  3  test_(onboard_window_fill|ring_error_at_swap|pivot_failure_midstream|factor_targets)$"
  "soak_odd   test_soak              20   13  12  3  3  3  256  3  test_soak"
  "soak_small test_soak              16   12   8  2  2  2  256  2  test_soak"
  "soak_bl4   test_soak              32   16   8  4  4  2  256  4  test_soak"
  "corners    test_corners           64   16   8  4  2  2   16  2  test_corners\.test_\w+$"
  "seg_runs   test_segments        1024    8   8  1  2  2  256  5  test_(materials_by_segment|segment_run_slots)$"
  "seg_bl4    test_segments          32   16   8  4  4  2  256  4  \.test_(?!(segmented_window_fill|materials_by_segment)$)\w+$"
  "default    test_top_default     1024  256  64  4  8  8  256  4  test_default_two_lines$"
  "defwin_long  test_top_default     1024  256  64  4  2  2  256  2  test_default_window_fill$"
  "fullwin_long test_top_default     1024  256  64  4  8  8  256  4  test_default_first_window$"
  "segwin_long  test_top_default     1024  256  64  4  4  2  256  4  test_default_segmented_window$"
)

# ============================================================================
# Simulator of each build
# ============================================================================
# The long builds run on Verilator, several times faster than the simulator
# on the default datapath. Their model is built at -O2 without coverage,
# keeps the concurrent assertions and gives VPI access to the wrapper alone,
# because the long tests reach no signal below its ports. One thread is the
# default because a threaded model slows down badly on a loaded machine.
verilator_builds="${TOP_VERILATOR_BUILDS-defwin_long fullwin_long segwin_long}"

# Far ends of D and PIXELS and two of the three soaks, each over 5 minutes
# on the simulator, kept out of CI to hold it near an hour
outside_ci="range_d64 range_mid target_d64 walker_d36 soak_odd soak_bl4 range_bl16_faults range_wb8_faults"
verilator_env=(VERILATOR_COVERAGE=0 VERILATOR_PUBLIC_DEPTH=1
               VERILATOR_OPT="${TOP_VERILATOR_OPT:--O2}"
               VERILATOR_THREADS="${TOP_VERILATOR_THREADS:-1}")

on_verilator() {
  [[ " $verilator_builds " == *" $1 "* ]]
}

# ============================================================================
# Job list
# ============================================================================
# A build with one test runs whole, as job NAME. A build with several tests
# is compiled once into the simulator's cache (NAME.compile) and runs each
# test in a process of its own (NAME.MODULE.TEST), so that its tests spread
# over the cores. Jobs are ordered by their last measured seconds, from
# the build folder or else from top_seconds.txt, longest first; a job never
# measured comes first.
if [[ "$mode" == one ]]; then
  wanted=("${job%%.*}")
fi
if [[ "$mode" == long ]]; then
  for entry in "${runs[@]}"; do
    name="${entry%% *}"
    [[ "$name" == *_long ]] && echo "$name"
  done
  exit 0
fi
if [[ "$mode" == outside ]]; then
  echo "$outside_ci"
  exit 0
fi
selected=()
for entry in "${runs[@]}"; do
  name="${entry%% *}"
  if [[ ${#wanted[@]} -eq 0 ]]; then
    [[ "$name" != "default" && "$name" != *_long && " $outside_ci " != *" $name "* ]] \
      && selected+=("$entry")
  else
    for w in "${wanted[@]}"; do
      [[ "$w" == "$name" ]] && selected+=("$entry")
    done
  fi
done
[[ ${#selected[@]} -gt 0 ]] || { echo "run_top: no build matches ${wanted[*]}" >&2; exit 2; }

mkdir -p "$out"

# One line per job: JOB NEEDS SECONDS COVERED, NEEDS "-" for none, COVERED
# the folder of the coverage run that stands for the job, or "-". The
# covered list is read only when the argument names it.
job_list() {
  ENTRIES="$(printf '%s\n' "${selected[@]}")" \
    python3 - "$here" "$out/seconds.txt" "$seconds_seed" "${1:-}" <<'PY'
import os
import re
import sys

here, measured, seed, covered_path = sys.argv[1:5]
sys.path.insert(0, os.path.join(here, "..", "model"))
import rxd_model  # noqa: E402
pattern = re.compile(r"@cocotb\.test\b[^\n]*\n(?:@[^\n]*\n)*async def (test_\w+)")
names = {}

def tests(module):
    if module not in names:
        with open(os.path.join(here, module + ".py")) as handle:
            names[module] = [f"{module}.{t}" for t in pattern.findall(handle.read())]
    return names[module]

seconds = {}
for path in (seed, measured):
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 2 and not words[0].startswith("#"):
                    seconds[words[0]] = float(words[1])

# Covered list: BUILD, the eight parameters, MODULE.TEST and the coverage
# run's folder. A line of a selected build with other parameters stops the
# run, so that an edit of either list cannot skip a test silently.
covered = {}
params = {}
selects = {}
if covered_path:
    try:
        with open(covered_path) as handle:
            lines = [line.split() for line in handle if line.strip()]
    except OSError:
        print(f"run_top: no covered list {covered_path}", file=sys.stderr)
        sys.exit(2)
    for words in lines:
        if len(words) != 11:
            print(f"run_top: covered list: bad line {' '.join(words)}", file=sys.stderr)
            sys.exit(2)
        covered[(words[0], words[9])] = (words[1:9], words[10])

jobs = []
for order, entry in enumerate(os.environ["ENTRIES"].splitlines()):
    words = entry.split()
    name, modules, flt = words[0], words[1].split(","), words[10]
    params[name] = words[2:10]
    problems = rxd_model.Build(*[int(v) for v in words[2:10]]).check()
    if problems:
        print(f"run_top: build {name}: {'; '.join(problems)}", file=sys.stderr)
        sys.exit(2)
    found = [t for m in modules for t in tests(m) if re.search(flt, t)]
    if not found:
        print(f"run_top: build {name} selects no test", file=sys.stderr)
        sys.exit(2)
    selects[name] = found
    for (build, test), (values, run) in covered.items():
        if build == name and values != words[2:10]:
            print(f"run_top: build {name} ({' '.join(words[2:10])}) differs from its "
                  f"coverage run {os.path.basename(run)} ({' '.join(values)})", file=sys.stderr)
            sys.exit(2)
    runs = {t: covered[(name, t)][1] for t in found if (name, t) in covered}
    if len(found) == 1:
        jobs.append((name, "-", seconds.get(name), order, runs.get(found[0], "-")))
        continue
    compile_job = f"{name}.compile"
    jobs.append((compile_job, "-", seconds.get(compile_job), order,
                 "all" if len(runs) == len(found) else "-"))
    for test in found:
        jobs.append((f"{name}.{test}", compile_job, seconds.get(f"{name}.{test}"), order,
                     runs.get(test, "-")))

# Every build of the covered list must exist and have a test run under
# coverage. A coverage run may hold tests that the build leaves to another.
if covered_path and os.environ.get("CHECK") == "1":
    status = 0
    for build in sorted({build for build, _ in covered}):
        mine = [j for j in jobs if j[0].split(".")[0] == build and not j[0].endswith(".compile")]
        skip = [j for j in mine if j[4] != "-"]
        if build not in params:
            print(f"run_top: covered list names no build {build}", file=sys.stderr)
            status = 2
        elif not skip:
            print(f"run_top: covered list: no test of build {build} is run under coverage",
                  file=sys.stderr)
            status = 2
        else:
            print(f"run_top: {build}: {len(skip)} of {len(mine)} tests run under coverage")

    # Spare list: the eight parameters, MODULE.TEST and the coverage run's
    # name. Each spare run must be the test of exactly one build here, at
    # its parameters and not left to coverage, so that it runs once.
    spare_path = os.environ.get("TOP_SPARE", "")
    if spare_path:
        with open(spare_path) as handle:
            spare = [line.split() for line in handle if line.strip()]
        placed = 0
        for words in spare:
            if len(words) != 10:
                print(f"run_top: spare list: bad line {' '.join(words)}", file=sys.stderr)
                status = 2
                continue
            values, test, run = words[:8], words[8], words[9]
            homes = [b for b in params if params[b] == values and test in selects[b]
                     and (b, test) not in covered]
            if len(homes) != 1:
                where = ", ".join(homes) if homes else "no build"
                print(f"run_top: spare coverage run {run} runs in {where}", file=sys.stderr)
                status = 2
            else:
                placed += 1
        print(f"run_top: {placed} of {len(spare)} spare coverage runs run on the simulator")
    sys.exit(status)

# A compile goes ahead of its longest test
longest = {}
for job, needs, secs, _, _ in jobs:
    if needs != "-" and secs is not None:
        longest[needs] = max(longest.get(needs, 0), secs)
jobs = [(job, needs, longest.get(job, secs), order, run)
        for job, needs, secs, order, run in jobs]

# Never measured first, then longest first, then list order
jobs.sort(key=lambda j: (j[2] is not None, -(j[2] or 0), j[0] not in longest, j[3]))
for job, needs, secs, _, run in jobs:
    print(job, needs, "-" if secs is None else int(secs), run)
PY
}

entry_of() {
  local e
  for e in "${selected[@]}"; do
    [[ "${e%% *}" == "$1" ]] && { echo "$e"; return 0; }
  done
  return 1
}

# ============================================================================
# One job
# ============================================================================
# A job writes its exit status and wall time beside its log. A test whose
# compile failed is not started and fails.
job_body() {
  local name="${1%%.*}" rest="" entry module pixels in_bands det lanes block window fifo segments
  local filter
  local status=0
  [[ "$1" == *.* ]] && rest="${1#*.}"
  entry="$(entry_of "$name")" || { echo "run_top: no job $1" > "$out/$1.log"; return 2; }
  read -r _ module pixels in_bands det lanes block window fifo segments filter <<<"$entry"
  local env=(INO_BUILD="$pixels,$in_bands,$det,$lanes,$block,$window,$fifo,$segments")
  local opts=(-t ino_rxd_tb -f "$flist" -p "$here:$root/dv/model" -k "$here/known_issues.txt"
              -G PIXELS="$pixels" -G IN_BANDS="$in_bands" -G DET_BANDS="$det" -G LANES="$lanes"
              -G BLOCK_LINES="$block" -G WINDOW_BLOCKS="$window" -G FIFO_WORDS="$fifo"
              -G SEGMENTS="$segments")

  # Runner, shared compile and compile-only switch of the build's simulator
  local runner="$root/tools/run-cocotb.sh" shared=(SIM_CACHE="$out/$name/cache")
  local compile_only=(SIM_COMPILE_ONLY=1)
  if on_verilator "$name"; then
    runner="$root/dv/cov/run-verilator.sh"
    env+=("${verilator_env[@]}")
    shared=(VERILATOR_OBJ="$out/$name/obj")
    compile_only=(VERILATOR_COMPILE_ONLY=1)
  fi

  if [[ -z "$rest" ]]; then
    env "${env[@]}" "$runner" -b "$out/$name" -m "$module" -e "$filter" \
      "${opts[@]}" > "$out/$1.log" 2>&1 || status=$?
  elif [[ "$rest" == compile ]]; then
    rm -rf "$out/$name/cache"
    env "${env[@]}" "${shared[@]}" "${compile_only[@]}" "$runner" \
      -b "$out/$name" -m "$module" "${opts[@]}" > "$out/$1.log" 2>&1 || status=$?
  elif [[ "$(cat "$out/$name.compile.status" 2>/dev/null)" != 0 ]]; then
    echo "run_top: $name.compile failed or did not run" > "$out/$1.log"
    status=1
  else
    mkdir -p "$out/$name/$rest"
    env "${env[@]}" "${shared[@]}" "$runner" \
      -b "$out/$name/$rest" -m "${rest%%.*}" -e "^${rest//./\\.}\$" "${opts[@]}" \
      > "$out/$1.log" 2>&1 || status=$?
  fi
  return "$status"
}

# A job that a coverage run stands for is not run. Its status names the run,
# and the summary reads that run's status.
skip_job() {
  echo covered > "$out/$1.status"
  echo "$2" > "$out/$1.covered"
  if [[ "$2" == all ]]; then
    echo "=== $1: not needed, every test of the build runs under coverage"
  else
    echo "=== $1: run under coverage (${2##*/})"
  fi
}

run_job() {
  local status=0 wall user system TIMEFORMAT="%0R %0U %0S"
  rm -f "$out/$1.status"
  { time job_body "$1" || status=$?; } 2> "$out/$1.time"
  echo "$status" > "$out/$1.status"
  read -r wall user system < <(tail -n 1 "$out/$1.time")
  echo "$1 $wall" > "$out/$1.seconds"
  echo "=== $1: status $status, $wall s wall, $((user + system)) s CPU"
  return "$status"
}

# ============================================================================
# Results
# ============================================================================
# Every test of a build counts, from its results file, and so does the exit
# status of its run: a failed concurrent assertion or simulator error fails
# the build even where the results file shows passes.
summary() {
  local list passed=0 failed=0 known=0 cov_runs=0 failures=() name counts good bad listed under
  list="$(job_list "$covered_file")" || return 2
  cat "$out"/*.seconds 2>/dev/null | sort -k2 -n -r > "$out/seconds.txt.new" \
    && mv "$out/seconds.txt.new" "$out/seconds.txt"
  for entry in "${selected[@]}"; do
    name="${entry%% *}"
    echo "=== $name"
    counts="$(JOBS="$(awk -v b="$name" '$1 == b || index($1, b ".") == 1 { print $1, $4 }' <<<"$list")" \
      python3 - "$out" "$here/known_issues.txt" <<'PY'
import os
import sys
import xml.etree.ElementTree as ET

out, known_file = sys.argv[1:3]
with open(known_file) as handle:
    known = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
good = bad = listed = covered = 0
for line in os.environ["JOBS"].splitlines():
    job, run = line.split()
    build, _, rest = job.partition(".")
    if rest == "compile":
        continue
    status_file = os.path.join(out, job + ".status")
    status = open(status_file).read().strip() if os.path.exists(status_file) else "missing"
    if status == "covered":
        # Skipped here, so the coverage run's own status counts
        run_status = os.path.join(run, "status")
        if run == "-":
            print(f"  {job}: skipped, and no coverage run stands for it", file=sys.stderr)
            bad += 1
        elif not os.path.exists(run_status):
            print(f"  {job}: coverage run {os.path.basename(run)} has no status", file=sys.stderr)
            bad += 1
        elif open(run_status).read().strip() != "0":
            print(f"  {job}: coverage run {os.path.basename(run)} failed", file=sys.stderr)
            bad += 1
        else:
            covered += 1
        continue
    results = os.path.join(out, build, rest, "results.xml") if rest else \
              os.path.join(out, build, "results.xml")
    try:
        cases = list(ET.parse(results).getroot().iter("testcase"))
    except (OSError, ET.ParseError):
        print(f"  {job}: no results (status {status}), see {job}.log", file=sys.stderr)
        bad += 1
        continue
    fails = [c for c in cases if c.find("failure") is not None or c.find("error") is not None]
    names = [f"{c.get('classname')}.{c.get('name')}" for c in fails]
    new = [n for n in names if n not in known]
    for n in names:
        print(f"  {job}: {'known issue' if n in known else 'FAIL'} {n}", file=sys.stderr)
    good += len(cases) - len(fails)
    listed += len(fails) - len(new)
    bad += len(new)
    if not cases:
        print(f"  {job}: ran no test", file=sys.stderr)
        bad += 1
    elif status not in ("0", "missing") and not new:
        # Known issues end the run with status 0, so this is another failure
        print(f"  {job}: status {status}, see {job}.log", file=sys.stderr)
        bad += 1
    elif status == "missing":
        print(f"  {job}: no status", file=sys.stderr)
        bad += 1
print(good, bad, listed, covered)
PY
)"
    read -r good bad listed under <<<"$counts"
    echo "$name: $good passed, $bad failed, $listed known issues, $under run under coverage"
    passed=$((passed + good))
    failed=$((failed + bad))
    known=$((known + listed))
    cov_runs=$((cov_runs + under))
    [[ "$bad" != "0" || $((good + listed + under)) == "0" ]] && failures+=("$name")
  done
  if [[ -f "$out/seconds.txt" ]]; then
    echo "=== slowest jobs (s)"
    head -n 8 "$out/seconds.txt" | sed 's/^/  /'
  fi
  [[ ${#failures[@]} -gt 0 ]] && echo "failing builds: ${failures[*]}"
  echo "$passed passed, $failed failed, $known known issues, $cov_runs run under coverage"
  [[ $failed -eq 0 && ${#failures[@]} -eq 0 ]]
}

# ============================================================================
# Modes
# ============================================================================
case "$mode" in
  list)
    job_list | awk '{ print $1 "=" ($2 == "-" ? "" : $2) }'
    exit "${PIPESTATUS[0]}"
    ;;
  check)
    [[ -n "$covered_file" ]] || { echo "run_top: -c needs TOP_COVERED" >&2; exit 2; }
    CHECK=1 job_list "$covered_file"
    exit $?
    ;;
  one)
    run="-"
    if [[ -n "$covered_file" ]]; then
      if ! list="$(job_list "$covered_file" 2> "$out/$job.log")"; then
        cat "$out/$job.log" >&2
        echo 2 > "$out/$job.status"
        exit 2
      fi
      run="$(awk -v j="$job" '$1 == j { print $4 }' <<<"$list")"
    fi
    if [[ -n "$run" && "$run" != "-" ]]; then
      skip_job "$job" "$run"
      exit 0
    fi
    run_job "$job"
    exit $?
    ;;
  summary)
    summary
    exit $?
    ;;
esac

# Up to JOBS processes at a time, each test after its build's compile
list="$(job_list "$covered_file")" || exit 2
rm -f "$out"/*.status
pending=()
while read -r name needs _ run; do
  if [[ "$run" != "-" ]]; then
    skip_job "$name" "$run"
    continue
  fi
  pending+=("$name:$needs")
done <<<"$list"
declare -A started=()
while [[ ${#pending[@]} -gt 0 ]]; do
  next=()
  for item in "${pending[@]}"; do
    name="${item%%:*}"
    needs="${item#*:}"
    if [[ $(jobs -rp | wc -l) -ge $jobs ]]; then
      next+=("$item")
      continue
    fi
    if [[ "$needs" != "-" && ! -f "$out/$needs.status" ]]; then
      next+=("$item")
      continue
    fi
    echo "=== $name started"
    run_job "$name" &
  done
  pending=("${next[@]}")
  [[ ${#pending[@]} -gt 0 ]] && wait -n
done
wait
summary
