#!/usr/bin/env bash
# ============================================================================
# run_top.sh : top-level cocotb suite over the tested builds
# ============================================================================
# run_top.sh [-j JOBS] [BUILD...]   no build names runs every build but the named-only ones
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
out="${BUILD_DIR:-$root/build/dv}"
flist="${TB_FILELIST:-$root/dv/tb/tb.f}"

jobs=1
while getopts "j:" opt; do
  case "$opt" in
    j) jobs="$OPTARG" ;;
    *) echo "usage: run_top.sh [-j JOBS] [BUILD...]" >&2; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
wanted=("$@")

# ============================================================================
# Builds
# ============================================================================
# name  modules  PIXELS IN_BANDS DET_BANDS LANES BLOCK_LINES WINDOW_BLOCKS FIFO_WORDS  filter
# The range builds come first because they run longest.
runs=(
  "range_d64    test_range                                     16   64  64  1  2  2  256  test_window_fill(_onboard)?$"
  "range_mid    test_range                                   1028   40  36  7  2  2  256  test_window_fill(_onboard)?$"
  "range_bl16   test_range,test_top,test_review                24   12   8  5 16  2  256  test_(window_fill|window_fill_onboard|single_bit_upsets|double_bit_\w+|reset_mid_traffic|reset_first_cycle|axi_backpressure|axi_random_backpressure)$"
  "range_wb8    test_range,test_top,test_review,test_walker    24   16   8  6  2  8  256  test_(window_fill|window_fill_onboard|walker_sweep_period|single_bit_upsets|double_bit_\w+|reset_mid_traffic|reset_first_cycle|axi_backpressure|axi_random_backpressure)$"
  "range_p2048  test_range                                   2048    8   8  8  2  2  256  test_window_fill(_onboard)?$"
  "walker_d36   test_walker                                    64   40  36  1  2  2  256  test_walker_sweep_period$"
  "target_d64   test_factor_top                                16   64  64  1  2  2  256  test_factor_targets$"
  "target_d36   test_factor_top                                16   40  36  1  2  2  256  test_factor_targets$"
  "small_up   test_top,test_walker   16   12   8  2  2  2  256  test_(window_statistics|single_bit_upsets|uniform_scene|double_bit_\w+|walker_sweep_period)$"
  "small_l2   test_top               16   12   8  2  2  2  256  \.test_(?!full_output_ring|window_statistics|single_bit_upsets|uniform_scene|double_bit_)"
  "review     test_review            16   12   8  2  2  2  256  \.test_(?!axi_random_backpressure)"
  "odd        test_top,test_walker   20   13  12  3  3  3  256  test_(host_end_to_end|window_statistics|double_bit_transposer|ram_inventory|walker_sweep_period)$"
  "lanes3     test_top               24   16   8  3  2  2  256  test_(host_end_to_end|window_statistics|ram_inventory)$"
  "lanes8     test_top,test_review   32   16   8  8  2  2  256  test_(host_end_to_end|no_statistics|double_bit_w_bank|ram_inventory|axi_random_backpressure)$"
  "lanes1     test_top               16    8   8  1  2  2  256  test_(host_end_to_end|no_statistics|ram_inventory)$"
  "lanes7     test_top,test_walker   28   16   8  7  2  2  256  test_(host_end_to_end|window_statistics|walker_sweep_period)$"
  "ring_f16   test_top               32    8   8  4  2  2   16  test_full_output_ring"
  "factor_a   test_factor_top        16   16   8  4  2  2  256  test_(onboard_window_fill|pivot_failure_midstream|uniform_from_start|ring_error_at_swap|ring_error_restart_then_abort|double_bit_work_ram)$"
  "factor_b   test_factor_top        16   16   8  4  2  2  256  test_(bandmap_change_onboard|background_change|host_mode_toggle|pending_bank_not_written|single_bit_work_ram|reset_mid_run|factor_targets|factor_target_beyond_range)$"
  "factor_odd test_factor_top        20   13  12  3  3  3  256  test_(onboard_window_fill|ring_error_at_swap|pivot_failure_midstream|factor_targets)$"
  "defwin     test_top_default     1024  256  64  4  2  2  256  test_default_window_fill$"
  "default    test_top_default     1024  256  64  4  8  8  256  test_default_two_lines$"
  "default_win test_top_default    1024  256  64  4  8  8  256  test_default_first_window$"
)

# Run only when named
named_only=" default defwin default_win "

selected=()
for entry in "${runs[@]}"; do
  name="${entry%% *}"
  if [[ ${#wanted[@]} -eq 0 ]]; then
    [[ "$named_only" != *" $name "* ]] && selected+=("$entry")
  else
    for w in "${wanted[@]}"; do
      [[ "$w" == "$name" ]] && selected+=("$entry")
    done
  fi
done
[[ ${#selected[@]} -gt 0 ]] || { echo "run_top: no build matches ${wanted[*]}" >&2; exit 2; }

run_build() {
  local name module pixels in_bands det lanes block window fifo filter
  read -r name module pixels in_bands det lanes block window fifo filter <<<"$1"
  INO_BUILD="$pixels,$in_bands,$det,$lanes,$block,$window,$fifo" \
    "$root/tools/run-cocotb.sh" -b "$out/$name" -t ino_rxd_tb -f "$flist" -m "$module" \
    -p "$here:$root/dv/model" -e "$filter" -k "$here/known_issues.txt" \
    -G PIXELS="$pixels" -G IN_BANDS="$in_bands" -G DET_BANDS="$det" -G LANES="$lanes" \
    -G BLOCK_LINES="$block" -G WINDOW_BLOCKS="$window" -G FIFO_WORDS="$fifo" \
    > "$out/$name.log" 2>&1
}

# ============================================================================
# Runs, up to JOBS at a time
# ============================================================================
mkdir -p "$out"
for entry in "${selected[@]}"; do
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
  echo "=== ${entry%% *} started"
  run_build "$entry" &
done
wait

# ============================================================================
# Results
# ============================================================================
passed=0
failed=0
known=0
failures=()
for entry in "${selected[@]}"; do
  name="${entry%% *}"
  echo "=== $name"
  grep -E "\*\* test" "$out/$name.log" || tail -5 "$out/$name.log"
  if [[ -f "$out/$name/results.xml" ]]; then
    counts="$(python3 - "$out/$name/results.xml" "$here/known_issues.txt" <<'PY'
import sys
import xml.etree.ElementTree as ET
root = ET.parse(sys.argv[1]).getroot()
with open(sys.argv[2]) as handle:
    known = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
cases = list(root.iter("testcase"))
bad = [c for c in cases if c.find("failure") is not None or c.find("error") is not None]
listed = [c for c in bad if f"{c.get('classname')}.{c.get('name')}" in known]
print(len(cases) - len(bad), len(bad) - len(listed), len(listed))
PY
)"
    read -r good bad listed <<<"$counts"
    echo "$name: $good passed, $bad failed, $listed known issues"
    passed=$((passed + good))
    failed=$((failed + bad))
    known=$((known + listed))
    [[ "$bad" != "0" || $((good + listed)) == "0" ]] && failures+=("$name")
  else
    echo "$name: no results"
    failed=$((failed + 1))
    failures+=("$name")
  fi
done

[[ ${#failures[@]} -gt 0 ]] && echo "failing builds: ${failures[*]}"
echo "$passed passed, $failed failed, $known known issues"
[[ $failed -eq 0 && ${#failures[@]} -eq 0 ]]
