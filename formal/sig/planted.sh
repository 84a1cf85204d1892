#!/usr/bin/env bash
# ============================================================================
# planted.sh : planted signature table faults the proofs must reject
# ============================================================================
# Usage: planted.sh WORK_DIR
#
# Each fault is applied to a copy of the RTL in WORK_DIR, and the named task
# must then end without a proof.
set -u

mkdir -p "$1"
work=$(cd "$1" && pwd)
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
failed=0

# ---------------------------------------------------------------------------
# Faults: name, task, file, sed expression
# ---------------------------------------------------------------------------
faults=(
  "copy_read_under_run_read|access|sig/ino_sig_table.sv|s/ \&\& !cp_r.issued \&\& !i_rd \&\& !hst_r.pend;/ \&\& !cp_r.issued \&\& !hst_r.pend;/"
  "swap_without_request|commit|sig/ino_sig_table.sv|s/^  assign swap_now   = ctl_r.pend \&\& (ctl_r.state == ST_IDLE)/  assign swap_now   = (ctl_r.state == ST_IDLE)/"
)

for fault in "${faults[@]}"; do
  IFS='|' read -r name task file expression <<< "$fault"
  copy=$work/${name}_$task
  rm -rf "$copy"
  mkdir -p "$copy/formal"
  cp -r "$root/rtl" "$copy/"
  cp -r "$root/formal/sig" "$copy/formal/"
  sed -i "$expression" "$copy/rtl/$file"
  if cmp -s "$root/rtl/$file" "$copy/rtl/$file"; then
    echo "$name $task: FAIL, fault not applied"
    failed=1
    continue
  fi
  (cd "$copy/formal/sig" && sby -f -d "$copy/run" sig.sby "$task" > "$copy/sby.log" 2>&1)
  result=$(tail -n 1 "$copy/sby.log")
  case $(grep -o 'DONE ([A-Z]*' "$copy/sby.log" | tail -n 1) in
    "DONE (FAIL")
      echo "$name $task: rejected, counterexample from reset" ;;
    "DONE (UNKNOWN")
      if grep -q 'Temporal induction failed' "$copy/sby.log"; then
        echo "$name $task: rejected, induction step fails"
      else
        echo "$name $task: FAIL, proof gave '$result'"
        failed=1
      fi ;;
    *)
      echo "$name $task: FAIL, proof gave '$result'"
      failed=1 ;;
  esac
done
exit $failed
