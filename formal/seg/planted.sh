#!/usr/bin/env bash
# ============================================================================
# planted.sh : planted scatter, ring and bank faults the proofs must reject
# ============================================================================
# Usage: planted.sh WORK_DIR
#
# Each fault is applied to a copy of the RTL in WORK_DIR, and the named task
# must then end without a proof. A counterexample from reset is reported as
# such. The small builds need thousands of cycles to reach a second line, so
# most faults show as a failed induction step, whose trace breaks the
# property itself.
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
  "chain_select_swapped|chain2|stats/ino_scatter_accum.sv|s/^    slot_sel = slot_seg_r.odd ? FINAL_SEL : !FINAL_SEL;/    slot_sel = slot_seg_r.odd ? !FINAL_SEL : FINAL_SEL;/"
  "chain_select_swapped|chain3|stats/ino_scatter_accum.sv|s/^    slot_sel = slot_seg_r.odd ? FINAL_SEL : !FINAL_SEL;/    slot_sel = slot_seg_r.odd ? !FINAL_SEL : FINAL_SEL;/"
  "write_hits_read_entry|ring2|stats/ino_stat_ring_table.sv|s/o_scat_wr_hit\[e\] = i_scat_wr \&\& (i_scat_wr_sel ? second_hot_r\[e\] : first_hot_r\[e\]);/o_scat_wr_hit[e] = i_scat_wr \&\& (i_scat_wr_sel ? first_hot_r[e] : second_hot_r[e]);/"
  "write_hits_read_entry|ring3|stats/ino_stat_ring_table.sv|s/o_scat_wr_hit\[e\] = i_scat_wr \&\& (i_scat_wr_sel ? second_hot_r\[e\] : first_hot_r\[e\]);/o_scat_wr_hit[e] = i_scat_wr \&\& (i_scat_wr_sel ? first_hot_r[e] : second_hot_r[e]);/"
  "write_to_active_half|coef2|coef/ino_coef_seg.sv|s/request_nxt.w_wr\[b\] = (1'(b) == idle_now) \& i_w_wr;/request_nxt.w_wr[b] = (1'(b) == act_now) \& i_w_wr;/"
  "write_to_active_half|coef3|coef/ino_coef_seg.sv|s/request_nxt.w_wr\[b\] = (1'(b) == idle_now) \& i_w_wr;/request_nxt.w_wr[b] = (1'(b) == act_now) \& i_w_wr;/"
  "run_writes_in_host_mode|coef2|coef/ino_coef_bank.sv|s/^    fact_en      = ~i_host_mode;/    fact_en      = 1'b1;/"
  "run_writes_in_host_mode|coef3|coef/ino_coef_bank.sv|s/^    fact_en      = ~i_host_mode;/    fact_en      = 1'b1;/"
)

for fault in "${faults[@]}"; do
  IFS='|' read -r name task file expression <<< "$fault"
  copy=$work/${name}_$task
  rm -rf "$copy"
  mkdir -p "$copy/formal" "$copy/dv/unit"
  cp -r "$root/rtl" "$copy/"
  cp -r "$root/formal/seq" "$root/formal/seg" "$copy/formal/"
  cp -r "$root/dv/unit/stats" "$copy/dv/unit/"
  sed -i "$expression" "$copy/rtl/$file"
  if cmp -s "$root/rtl/$file" "$copy/rtl/$file"; then
    echo "$name $task: FAIL, fault not applied"
    failed=1
    continue
  fi
  (cd "$copy/formal/seg" && sby -f -d "$copy/run" seg.sby "$task" > "$copy/sby.log" 2>&1)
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
