#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy and run its test
# ============================================================================
"""Run the mutant table. A mutant is killed when its test fails on a copy of
the tree that carries the one-line fault. A copy that does not build, a line
that no longer holds its old text, and a time-out are reported and fail the
run, because none of them is a kill. A survivor listed in equivalent.tsv
passes only when eqy proves the mutated unit equal to the original for every
parameter set given there.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "mutants" / "waivers.tsv"
EQUIVALENT = ROOT / "mutants" / "equivalent.tsv"
KNOWN = ROOT / "mutants" / "known_issues.tsv"
WORK = ROOT / "build" / "mutants"
COPY_ITEMS = ["rtl", "dv", "tools", "mutants", "lint", "syn", "formal", "Makefile"]


def load(path):
    if not path.exists():
        return []
    with path.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def make_copy(row):
    dest = WORK / row["id"]
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for item in COPY_ITEMS:
        src = ROOT / item
        if src.is_dir():
            shutil.copytree(src, dest / item,
                            ignore=shutil.ignore_patterns("__pycache__"))
        elif src.exists():
            shutil.copy2(src, dest / item)
    target = dest / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].split("//")[0].strip() != row["old"]:
        # the line moved: take the line nearest to the old place that still
        # holds the old text
        places = [i for i, text in enumerate(lines)
                  if text.split("//")[0].strip() == row["old"]]
        if not places:
            return None
        index = min(places, key=lambda i: (abs(i - index), i))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return dest


EQY_SIDE = """[{side}]
read_slang -D SYNTHESIS {params} {files} --top {top}
prep -top {top}
memory_map
flatten
"""


def proof_sections(proof):
    """Optional columns of a proof. Nets named in unmatched are left out of
    the matching on both sides, so that eqy proves the logic around them
    instead of the nets themselves. A partition of "one" joins the whole
    unit into one partition, which saves the start-up of thousands of small
    ones when the two sides differ in a constant or a few nets."""
    text = ""
    names = (proof.get("unmatched") or "").split()
    if names:
        lines = [f"{side}-nomatch {name}" for name in names for side in ("gold", "gate")]
        text += "\n[match *]\n" + "\n".join(lines) + "\n"
    if (proof.get("partition") or "").strip() == "one":
        text += "\n[collect *]\njoin *\n"
    return text


def prove_equivalent(row, dest, proof, timeout):
    """Run eqy on the original and the mutated unit, once per parameter set.
    A proof that fails, errs or runs out of time is not a proof."""
    for index, params in enumerate(proof["params"].split(";")):
        words = " ".join(f"-G {p}" for p in params.split())
        gold = " ".join(str(ROOT / f) for f in proof["files"].split())
        gate = " ".join(str(dest / f) for f in proof["files"].split())
        config = dest / f"eqy_{index}.eqy"
        config.write_text(
            EQY_SIDE.format(side="gold", params=words, files=gold, top=proof["top"])
            + "\n"
            + EQY_SIDE.format(side="gate", params=words, files=gate, top=proof["top"])
            + proof_sections(proof)
            + "\n[strategy sat]\nuse sat\ndepth 5\n")
        try:
            result = subprocess.run(["eqy", "-f", "-j", "1", "-d",
                                     str(dest / f"eqy_{index}"), str(config)],
                                    capture_output=True, text=True, timeout=timeout)
        except subprocess.TimeoutExpired:
            return False
        if result.returncode != 0:
            return False
    return True


def run_one(row, timeout, proof):
    start = time.monotonic()
    row, verdict, log = check_one(row, timeout, proof)
    return row, verdict, log, time.monotonic() - start


def check_one(row, timeout, proof):
    dest = make_copy(row)
    if dest is None:
        return row, "line-gone", ""
    build = subprocess.run(["make", "-s", "-C", str(dest), "compile-check"],
                           capture_output=True, text=True)
    if build.returncode != 0:
        return row, "no-build", build.stdout[-2000:] + build.stderr[-2000:]
    env = dict(os.environ, MUTANT=row["id"])
    try:
        test = subprocess.run(["make", "-s", "-C", str(dest), row["test"]],
                              capture_output=True, text=True, timeout=timeout,
                              env=env)
    except subprocess.TimeoutExpired:
        return row, "timeout", ""
    verdict = "killed" if test.returncode != 0 else "survived"
    if verdict == "survived" and proof is not None:
        if prove_equivalent(row, dest, proof, timeout):
            verdict = "equivalent"
    return row, verdict, test.stdout[-1500:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="units, separated by commas or spaces")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    rows = load(TABLE)
    units = set(u for u in re.split(r"[,\s]+", args.units) if u)
    if units:
        rows = [r for r in rows if r["unit"] in units]
    if not rows:
        print("mutants: no rows selected")
        sys.exit(1)
    waived = {w["id"]: w["reason"] for w in load(WAIVERS)}
    proofs = {p["id"]: p for p in load(EQUIVALENT)}
    known = {k["id"]: k["reason"] for k in load(KNOWN)}
    if len(waived) > 2:
        sys.exit("mutants: more than two waivers")

    WORK.mkdir(parents=True, exist_ok=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, args.timeout, proofs.get(row["id"]))
                   for row in rows]
        for future in concurrent.futures.as_completed(futures):
            results.append(future.result())

    results.sort(key=lambda item: item[0]["id"])
    # A listed survivor is an open known issue, not a waiver: it is reported
    # and counted apart, and a listed row that no longer survives fails, so
    # that the list is kept true.
    failed = 0
    listed = 0
    for row, verdict, log, seconds in results:
        ok = verdict in ("killed", "equivalent") or (
            verdict == "survived" and row["id"] in waived)
        note = f" (waived: {waived[row['id']]})" if row["id"] in waived else ""
        if row["id"] in known:
            ok = False
            if verdict == "survived":
                note = f" (known issue: {known[row['id']]})"
                listed += 1
            else:
                note = " (listed as a known issue, remove it from known_issues.tsv)"
                failed += 1
        print(f"{row['id']} {row['unit']:<16} {row['file']}:{row['line']} "
              f"{verdict}{note} {seconds:.0f} s")
        if not ok and row["id"] not in known:
            failed += 1
            if log:
                print("    " + log.strip().replace("\n", "\n    ")[-800:])
    print(f"mutants: {len(results) - failed - listed} passed, {failed} failed, "
          f"{listed} known issues")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
