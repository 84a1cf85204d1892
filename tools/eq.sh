#!/usr/bin/env bash
# ============================================================================
# eq.sh : eqcheck of one netlist against the RTL
# ============================================================================
# Usage: eq.sh -w WORK -t TOP -f FILELIST -n NETLIST [-s STAGES] [-G NAME=VALUE]...
#              [-l LIBERTY]... [-c CLOCK]... [-x free|dont_care] [-r INPUT=LEVEL]
#              [-R RESET_CYCLES] [-b WALL_S] [-j THREADS]
# Writes the reference of TOP at the given parameters, a job file from
# eq_job.yaml, and runs eqcheck on them. Only exit 0 of eqcheck passes;
# a missing netlist, stages folder or library fails before the run.
set -uo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
work=""; top=""; flist=""; netlist=""; stages=""; golden_x="free"
wall=3600; threads=3; reset=""; reset_cycles=1
params=(); libs=(); clocks=()
while getopts "w:t:f:n:s:G:l:c:x:r:R:b:j:" opt; do
  case "$opt" in
    w) work="$OPTARG" ;;
    t) top="$OPTARG" ;;
    f) flist="$OPTARG" ;;
    n) netlist="$OPTARG" ;;
    s) stages="$OPTARG" ;;
    G) params+=("-G" "$OPTARG") ;;
    l) libs+=("$OPTARG") ;;
    c) clocks+=("$OPTARG") ;;
    x) golden_x="$OPTARG" ;;
    r) reset="$OPTARG" ;;
    R) reset_cycles="$OPTARG" ;;
    b) wall="$OPTARG" ;;
    j) threads="$OPTARG" ;;
    *) echo "eq: bad option" >&2; exit 2 ;;
  esac
done
[[ -n "$work" && -n "$top" && -n "$flist" && -n "$netlist" ]] || {
  echo "eq: -w, -t, -f and -n are required" >&2; exit 2; }
((${#libs[@]} > 0)) || { echo "eq: no library given (-l)" >&2; exit 2; }
((${#clocks[@]} > 0)) || { echo "eq: no clock given (-c)" >&2; exit 2; }

fail() { echo "eq: $top: $*" >&2; exit 1; }

# ============================================================================
# Inputs
# ============================================================================
[[ -f "$netlist" ]] || fail "no netlist $netlist"
[[ -f "$flist" ]] || fail "no file list $flist"
for lib in "${libs[@]}"; do
  [[ -f "$lib" ]] || fail "no library $lib"
done
if [[ -n "$stages" ]]; then
  [[ -f "$stages/ladder.txt" ]] || fail "no stages in $stages (ladder.txt is missing)"
fi
flist="$(cd "$(dirname "$flist")" && pwd -P)/$(basename "$flist")"
for i in "${!libs[@]}"; do
  libs[$i]="$(cd "$(dirname "${libs[$i]}")" && pwd -P)/$(basename "${libs[$i]}")"
done

# eqcheck refuses a path through a symbolic link and inputs in its working
# folder, so it runs in the real folder with its inputs one folder below.
mkdir -p "$work"
work="$(cd "$work" && pwd -P)"
rm -rf "$work/in" "$work/eq.log" "$work/report.json" "$work/job.yaml"
mkdir -p "$work/in"

# Hard links keep the large netlist and stages from being copied
cp -l "$netlist" "$work/in/net.v" 2>/dev/null || cp "$netlist" "$work/in/net.v"
hints=""
if [[ -n "$stages" ]]; then
  cp -rl "$(cd "$stages" && pwd -P)" "$work/in/stages" 2>/dev/null \
    || cp -r "$(cd "$stages" && pwd -P)" "$work/in/stages"
  hints="'in/stages'"
fi

# ============================================================================
# Reference
# ============================================================================
cd "$work"
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=("--lib" "$lib")
done
start=$(date +%s)
gatesyn ref --top "$top" "${lib_args[@]}" "${params[@]}" \
  --findings in/ref.findings -o in/ref.v -F "$flist" > ref.log 2>&1 \
  || { tail -n 20 ref.log; fail "the reference was not written"; }
[[ -s in/ref.v ]] || fail "the reference is empty"

# Findings that bear on the check: x, z and the like besides names in use
grep -v -E '^(wire|memory|module|file|box) ' in/ref.findings > ref_findings.txt || true
if grep -q -E '^(stop|z|latch|async|init) ' ref_findings.txt; then
  cat ref_findings.txt
  fail "the reference findings hold a kind that the job does not handle"
fi

# ============================================================================
# Job
# ============================================================================
quote_list() {
  local out="" item
  for item in "$@"; do
    out+="${out:+, }'$item'"
  done
  echo "[$out]"
}

# Without a reset the check starts from any power-up of the netlist
reset_lines=""
if [[ -n "$reset" ]]; then
  reset_lines="reset: {${reset%%=*}: ${reset#*=}}\nreset_cycles: $reset_cycles"
fi

boxes=""
[[ -s in/ref.v.boxes ]] && boxes=", 'in/ref.v.boxes'"
sed -e "s|@REF@|'in/ref.v'$boxes|" \
    -e "s|@NET@|'in/net.v'$boxes|" \
    -e "s|@TOP@|$top|g" \
    -e "s|@LIBS@|$(quote_list "${libs[@]}")|" \
    -e "s|@CLOCKS@|$(quote_list "${clocks[@]}")|" \
    -e "s|@GOLDEN_X@|$golden_x|" \
    -e "s|@HINTS@|[$hints]|" \
    -e "s|@WALL@|$wall|" \
    -e "s|@THREADS@|$threads|" \
    -e "s|@RESET@|$reset_lines|" \
    "$here/eq_job.yaml" > job.yaml

# ============================================================================
# Check
# ============================================================================
# Standard cells and macros of the netlist
cells=$(grep -c -E '^\s*([A-Za-z0-9_]+_ASAP7_75t_R|fakeram7_[0-9x]+)\s' in/net.v || true)
settings="${params[*]:-}"
settings="${settings//-G /}"
echo "eq: $top ${settings:-(no parameters)}, $cells cells, golden_x $golden_x, reset ${reset:-none}, wall budget $wall s"
eqcheck --config job.yaml > eq.log 2>&1
status=$?
end=$(date +%s)
tail -n 15 eq.log
echo "eq: $top: eqcheck exit $status after $((end - start)) s"

{
  printf '%-12s %s\n' top "$top"
  printf '%-12s %s\n' parameters "${settings:-none}"
  printf '%-12s %s\n' cells "$cells"
  printf '%-12s %s\n' golden_x "$golden_x"
  printf '%-12s %s\n' reset "${reset:-none}"
  printf '%-12s %s\n' seconds "$((end - start))"
  printf '%-12s %s\n' exit "$status"
} > summary.txt

# Exit 0 alone is not taken without the verdict line that goes with it
if ((status == 0)) && ! grep -q 'Verdict: EQUIVALENT (exit 0)' eq.log; then
  fail "exit 0 without a verdict line in $work/eq.log"
fi

case "$status" in
  0) echo "eq: $top: equivalent" ;;
  1) fail "not equivalent, see $work/eq.log" ;;
  2) fail "no answer (exit 2), see $work/eq.log" ;;
  *) fail "eqcheck refused or could not run (exit $status), see $work/eq.log" ;;
esac
