#!/usr/bin/env bash
# ============================================================================
# planted.sh : planted SECDED faults the BDD proof must reject
# ============================================================================
# Usage: planted.sh WORK_DIR
#
# Each fault is applied to a copy of the codec in WORK_DIR, and the proof of
# the named flip count at 192 bits must end with a counterexample.
set -u

mkdir -p "$1"
work=$(cd "$1" && pwd)
here=$(cd "$(dirname "$0")" && pwd)
rtl=$here/../../rtl/prim
failed=0

# ---------------------------------------------------------------------------
# Faults: name, file, flips, sed expression
# ---------------------------------------------------------------------------
faults=(
  "double_on_single|ino_secded_dec.sv|1|s/^  assign o_double = (|o_syndrome) \& ~o_single;/  assign o_double = (|o_syndrome);/"
  "column_not_corrected|ino_secded_dec.sv|1|s/data_hit\[column\] = (o_syndrome == MATRIX\[column\]\[CHECK_W-1:0\]);/data_hit[column] = (o_syndrome == MATRIX[column][CHECK_W-1:0]) \&\& column != 100;/"
  "even_column|ino_secded_pkg.sv|2|s/^    return matrix;/    matrix[150] = secded_column_t'(3);\n    return matrix;/"
  "pair_as_single|ino_secded_dec.sv|2|s/^  assign o_single = SINGLE\[o_syndrome\];/  assign o_single = SINGLE[o_syndrome] | (o_syndrome == (MATRIX[0][CHECK_W-1:0] ^ MATRIX[1][CHECK_W-1:0]));/"
  "data_masks_double|ino_secded_dec.sv|2|s/^  assign o_double = (|o_syndrome) \& ~o_single;/  assign o_double = (|o_syndrome) \& ~o_single \& ~(\&data[20:0]);/"
)

for fault in "${faults[@]}"; do
  IFS='|' read -r name file flips expression <<< "$fault"
  copy=$work/$name
  rm -rf "$copy"
  mkdir -p "$copy"
  cp "$rtl"/ino_secded_pkg.sv "$rtl"/ino_secded_enc.sv "$rtl"/ino_secded_dec.sv "$copy"/
  sed -i "$expression" "$copy/$file"
  if cmp -s "$rtl/$file" "$copy/$file"; then
    echo "$name: FAIL, fault not applied"
    failed=1
    continue
  fi
  result=$("$here"/bdd_proof.sh 192 "$flips" "$copy/run" "$copy")
  case $result in
    "FAIL: counterexample"*)
      echo "$name: rejected" ;;
    *)
      echo "$name: FAIL, proof gave '$result'"
      failed=1 ;;
  esac
done
exit $failed
