#!/usr/bin/env bash
# ============================================================================
# bdd_proof.sh : SECDED flip miter proved constant by BDDs
# ============================================================================
# Usage: bdd_proof.sh DATA_W FLIPS WORK_DIR [SECDED_RTL_DIR]
#
# The miter is collapsed to global BDDs rather than given to a SAT solver,
# because the syndrome is a parity and SAT solvers stall on wide parities
# with free data. A parity keeps a small BDD in any variable order, so no
# XOR-tree rewriting is needed. The answer taken is the SAT check of the
# collapsed network, which must be UNSATISFIABLE.
set -u

data_w=$1
flips=$2
work=$3
here=$(cd "$(dirname "$0")" && pwd)
rtl=$(cd "${4:-$here/../../rtl/prim}" && pwd)
bdd_limit=${BDD_LIMIT:-20000000}
time_limit=${TIME_LIMIT:-600}

mkdir -p "$work"
cd "$work" || exit 2
rm -f miter.aig miter.map cex.txt yosys.log abc.log

# ---------------------------------------------------------------------------
# Miter to AIG
# ---------------------------------------------------------------------------
if ! yosys -q -l yosys.log -p "
    read_slang -G DATA_W=$data_w -G FLIPS=$flips \
      $rtl/ino_secded_pkg.sv $rtl/ino_secded_enc.sv $rtl/ino_secded_dec.sv \
      $here/secded_miter.sv --top secded_miter
    prep -flatten -top secded_miter
    bmuxmap
    aigmap
    opt_clean -purge
    write_aiger -map miter.map miter.aig" > /dev/null 2>&1; then
  echo "FAIL: miter not built (see yosys.log)"
  exit 1
fi
if grep -q -i '^warning' yosys.log; then
  echo "FAIL: warning while building the miter (see yosys.log)"
  exit 1
fi

# Free inputs: data and two flip indices
code_w=$(awk -v d="$data_w" 'BEGIN { r = 2; while (2 ^ (r - 1) - r < d) r++; print d + r }')
index_w=$(awk -v c="$code_w" 'BEGIN { w = 0; while (2 ^ w < c) w++; print w }')
read -r _ _ inputs _ outputs _ < <(head -n 1 miter.aig | tr -d '\r')
if [ "$inputs" != $((data_w + 2 * index_w)) ] || [ "$outputs" != 1 ]; then
  echo "FAIL: miter has $inputs inputs and $outputs outputs, expected $((data_w + 2 * index_w)) and 1"
  exit 1
fi

# ---------------------------------------------------------------------------
# BDD collapse and answer
# ---------------------------------------------------------------------------
timeout "$time_limit" yosys-abc -c "read_aiger miter.aig; strash; print_stats;
    collapse -B $bdd_limit; print_stats; strash; print_stats;
    sat -C 100000; write_cex cex.txt" > abc.log 2>&1
status=$?
if [ $status -eq 124 ]; then
  echo "FAIL: no answer in $time_limit s"
  exit 1
fi
if [ $status -ne 0 ]; then
  echo "FAIL: ABC exit status $status (see abc.log)"
  exit 1
fi

collapsed=$(grep -c 'nd = *1 .*bdd *= *0 ' abc.log)
empty=$(grep -c ' and = *0 ' abc.log)
if grep -q '^UNSATISFIABLE' abc.log && [ "$collapsed" -ge 1 ] && [ "$empty" -ge 1 ]; then
  echo "PASS: $data_w data bits, $code_w code bits, $flips flip(s), output constant 0"
  exit 0
fi
# Counterexample as port values, from the input map of the AIG
if grep -q '^SATISFIABLE' abc.log; then
  stimulus=$(python3 - miter.map cex.txt << 'PYTHON'
import sys
values = open(sys.argv[2]).read().split()[-1]
ports = {}
for line in open(sys.argv[1]):
    kind, index, bit, name = line.split()
    if kind == "input":
        ports[name] = ports.get(name, 0) | (int(values[int(index)]) << int(bit))
print(", ".join(f"{name} {value:#x}" for name, value in sorted(ports.items())))
PYTHON
)
  echo "FAIL: counterexample, $stimulus"
  exit 1
fi
echo "FAIL: undecided (see abc.log)"
exit 1
