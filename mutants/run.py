#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy and run its test
# ============================================================================
"""Run the mutant table. A mutant is killed when its test fails on a copy of
the tree that carries the one-line fault. A copy that does not build, a line
that no longer holds its old text, and a time-out are reported and fail the
run, because none of them is a kill. A survivor listed in equivalent.tsv
passes only when a sequential miter of the mutated and the original unit is
proved by abc for every parameter set given there, and the same proof finds
the planted fault of that row. Such a row tries its proof before its test.

Rows run on a thread pool of their own (--jobs), or one row per process
under make: --record keeps each row's verdict in the build folder, so that
make can run the rows on its own job slots, and --summary then judges them
all. --list prints the row ids, longest first.

A killed row records the build that killed it, from the line that the unit
script prints for its first failing build. first_builds.txt keeps that build
for each killed row, and the row's test runs it ahead of the others
(FIRST_BUILD), so that a late build does not wait for every earlier one.
--write-first and --write-seconds rewrite first_builds.txt and seconds.txt
from the recorded results.
"""

import argparse
import concurrent.futures
import csv
import json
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
RESULTS = WORK / "results"
SECONDS = ROOT / "mutants" / "seconds.txt"
FIRST = ROOT / "mutants" / "first_builds.txt"
COPY_ITEMS = ["rtl", "dv", "sw", "tools", "mutants", "lint", "syn", "formal", "Makefile"]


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


MITER_SIDE = """read_slang -D SYNTHESIS {params} {files} --top {top}
hierarchy -top {top}
setattr -mod -unset keep_hierarchy
proc
flatten
memory_map
opt_clean
{expose}rename -top {side}
design -stash {side}
"""

# Both sides start from the all-zero state, every input free (the reset
# included). Undefined constants become zero on both sides alike, so that
# abc compares defined logic.
MITER_TAIL = """design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
miter -equiv -flatten gold gate miter
hierarchy -top miter
setundef -undriven -zero
setundef -zero
setundef -init -zero
opt -fast
techmap
opt -fast
dffunmap
setundef -zero
setundef -undriven -zero
aigmap
write_aiger -zinit {aiger}
"""


def miter_verdict(work, top, gold, gate, params, timeout, expose=""):
    """Build a sequential miter of gold and gate with yosys and hand it to
    abc's dprove (register correspondence by induction, then fraiging).
    With expose, the registers that the yosys selection names become outputs
    of both sides as well, so that the miter compares them too.
    Returns equivalent, different or the reason it gave no answer."""
    work.mkdir(parents=True, exist_ok=True)
    words = " ".join(f"-G {p}" for p in params.split())
    exposed = f"expose -dff {expose}\n" if expose else ""
    aiger = work / "miter.aig"
    script = work / "miter.ys"
    script.write_text(
        MITER_SIDE.format(side="gold", params=words, files=gold, top=top,
                          expose=exposed)
        + MITER_SIDE.format(side="gate", params=words, files=gate, top=top,
                            expose=exposed)
        + MITER_TAIL.format(aiger=aiger))
    env = dict(os.environ, TMPDIR="/tmp")
    try:
        build = subprocess.run(["yosys", "-q", "-l", str(work / "miter.log"), str(script)],
                               capture_output=True, text=True, timeout=timeout, env=env)
        if build.returncode != 0:
            return "miter build failed"
        proof = subprocess.run(["yosys-abc", "-c", f"read_aiger {aiger}; strash; dprove"],
                               capture_output=True, text=True, timeout=timeout, env=env)
    except subprocess.TimeoutExpired:
        return "time-out"
    (work / "dprove.log").write_text(proof.stdout + proof.stderr)
    if proof.returncode != 0:
        return "abc failed"
    answer = proof.stdout.lower()
    if "networks are not equivalent" in answer:
        return "different"
    if "networks are equivalent" in answer:
        return "equivalent"
    # A miter without registers goes to abc's combinational check, which
    # answers on a line of its own
    if "has no latches" in answer:
        if re.search(r"^satisfiable\b", answer, re.MULTILINE):
            return "different"
        if re.search(r"^unsatisfiable\b", answer, re.MULTILINE):
            return "equivalent"
    return "undecided"


def plant(row, proof):
    """A copy with the planted fault. Without planted_old the planted text
    takes the place of the mutant on its line. With it, the copy keeps the
    mutant and the line of the same file that holds planted_old is replaced,
    for a mutant whose own line can only change the elaboration."""
    if not proof["planted_old"]:
        return make_copy(dict(row, id=row["id"] + "_planted", new=proof["planted_new"]))
    dest = make_copy(dict(row, id=row["id"] + "_planted"))
    if dest is None:
        return None
    target = dest / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    places = [i for i, text in enumerate(lines)
              if text.split("//")[0].strip() == proof["planted_old"]]
    if len(places) != 1:
        return None
    index = places[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + proof["planted_new"] + "\n"
    target.write_text("".join(lines))
    return dest


def prove_equivalent(row, dest, proof, timeout):
    """Prove the mutated unit equal to the original for every parameter set,
    then plant a fault on the same line (the planted column) and require the
    same proof to find the difference. A proof that passes its planted fault
    proves nothing, so it fails the row."""
    planted = plant(row, proof)
    if planted is None:
        return False, "planted fault: line gone"
    notes = []
    for index, params in enumerate(proof["params"].split(";")):
        gold = " ".join(str(ROOT / f) for f in proof["files"].split())
        for side, copy, want in (("mutant", dest, "equivalent"),
                                 ("planted", planted, "different")):
            gate = " ".join(str(copy / f) for f in proof["files"].split())
            start = time.monotonic()
            verdict = miter_verdict(dest / f"proof_{index}_{side}", proof["top"],
                                    gold, gate, params, timeout,
                                    proof.get("expose") or "")
            notes.append(f"{params or 'defaults'} {side}: {verdict} "
                         f"{time.monotonic() - start:.0f} s")
            if verdict != want:
                return False, "; ".join(notes)
    return True, "; ".join(notes)


def run_one(row, timeout, proof, first):
    start = time.monotonic()
    row, verdict, log, killer = check_one(row, timeout, proof, first)
    return row, verdict, log, time.monotonic() - start, killer


def child_env(row):
    """The copy's make runs alone on its one slot. The settings of a calling
    make (its jobserver and its command-line variables) are not passed on.
    Variables set on the calling make's command line reach the environment
    too, and SKIP_COVERED would leave the copy's tests to coverage runs that
    the copy never makes, so it is dropped as well. The unit scripts stop at
    the first failing build, since one failure kills the row."""
    env = {k: v for k, v in os.environ.items()
           if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES",
                        "SKIP_COVERED", "TOP_COVERED")}
    env["MUTANT"] = row["id"]
    env["STOP_AT_FAILURE"] = "1"
    return env


def unit_log(row, dest):
    """The log of the row's unit test in the copy (test-X writes unit-X.log)."""
    return dest / "build" / "log" / f"unit-{row['test'].removeprefix('test-')}.log"


def killing_build(text):
    """The first failing build that the unit script names, or None."""
    found = re.findall(r"^\S+: first failing build (\S+)$", text, re.MULTILINE)
    return found[0] if found else None


def check_one(row, timeout, proof, first):
    dest = make_copy(row)
    if dest is None:
        return row, "line-gone", "", None
    build = subprocess.run(["make", "-s", "-C", str(dest), "compile-check"],
                           capture_output=True, text=True, env=child_env(row))
    if build.returncode != 0:
        return row, "no-build", build.stdout[-2000:] + build.stderr[-2000:], None
    # A row with a proof tries it first, since an equivalent mutant would
    # run its whole test to no end. An unproved row still runs its test.
    notes = ""
    if proof is not None:
        proved, notes = prove_equivalent(row, dest, proof, timeout)
        if proved:
            return row, "equivalent", notes, None
    env = child_env(row)
    if first:
        env["FIRST_BUILD"] = first
    try:
        test = subprocess.run(["make", "-s", "-C", str(dest), row["test"]],
                              capture_output=True, text=True, timeout=timeout,
                              env=env)
    except subprocess.TimeoutExpired:
        return row, "timeout", notes, None
    verdict = "killed" if test.returncode != 0 else "survived"
    log = test.stdout[-1500:]
    try:
        unit_text = unit_log(row, dest).read_text(errors="replace")
    except OSError:
        unit_text = ""
    # A first build that the unit script does not know stops it before any
    # build runs, which is no kill
    refused = re.search(r"^\S+: unknown FIRST_BUILD .*$", unit_text, re.MULTILINE)
    if refused:
        verdict = "bad-first-build"
        log = refused.group(0) + "\n" + log
    killer = killing_build(unit_text) if verdict == "killed" else None
    if verdict == "killed" and killer is None:
        log = f"no first failing build in {unit_log(row, dest).name}\n{log}"
    if notes:
        log = f"proof: {notes}\n{log}"
    return row, verdict, log, killer


def row_seconds():
    """Seconds of each row: the seed file, then the last recorded runs."""
    seconds = {}
    if SECONDS.exists():
        for line in SECONDS.read_text().splitlines():
            words = line.split()
            if len(words) == 2 and not words[0].startswith("#"):
                seconds[words[0]] = float(words[1])
    for path in RESULTS.glob("*.json") if RESULTS.exists() else []:
        try:
            seconds[path.stem] = json.loads(path.read_text())["seconds"]
        except (OSError, ValueError, KeyError):
            pass
    return seconds


def first_builds():
    """The build that killed each row, from first_builds.txt. A line that is
    not a comment and not ID BUILD stops the run rather than being skipped."""
    first = {}
    if FIRST.exists():
        for number, line in enumerate(FIRST.read_text().splitlines(), 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if len(words) != 2:
                sys.exit(f"mutants: {FIRST.name} line {number} is not ID BUILD: {line}")
            first[words[0]] = words[1]
    return first


def record(result):
    row, verdict, log, seconds, killer = result
    RESULTS.mkdir(parents=True, exist_ok=True)
    path = RESULTS / f"{row['id']}.json"
    path.write_text(json.dumps({"verdict": verdict, "log": log, "seconds": seconds,
                                "first_build": killer}))


def recorded(row):
    """The recorded result of a row, or a missing verdict, which fails."""
    path = RESULTS / f"{row['id']}.json"
    try:
        data = json.loads(path.read_text())
        return row, data["verdict"], data["log"], data["seconds"], data.get("first_build")
    except (OSError, ValueError, KeyError):
        return row, "missing", "", 0.0, None


def id_key(name):
    return (len(name), name)


def write_first(rows):
    """Rewrite first_builds.txt: the recorded killing build of each selected
    row replaces its entry, a row recorded as not killed loses it, and the
    other rows keep theirs. A killed row without a parsed build keeps its old
    entry and fails the command."""
    table = {r["id"] for r in load(TABLE)}
    first = {k: v for k, v in first_builds().items() if k in table}
    unparsed = []
    for row, verdict, _, _, killer in (recorded(r) for r in rows):
        if verdict == "missing":
            continue
        if verdict != "killed":
            first.pop(row["id"], None)
        elif killer is None:
            unparsed.append(row["id"])
        else:
            first[row["id"]] = killer
    lines = ["# Build that killed each mutant row, which the row's test runs first.",
             "# Written by python3 mutants/run.py --write-first from the recorded results."]
    lines += [f"{key} {first[key]}" for key in sorted(first, key=id_key)]
    FIRST.write_text("\n".join(lines) + "\n")
    print(f"mutants: {len(first)} rows in {FIRST.name}")
    if unparsed:
        print(f"mutants: no killing build in the log of {' '.join(unparsed)}")
        sys.exit(1)


def write_seconds():
    """Rewrite seconds.txt from the seed file and the recorded results."""
    table = {r["id"] for r in load(TABLE)}
    seconds = {k: v for k, v in row_seconds().items() if k in table}
    lines = ["# Seconds of each row for the longest-first order of run.py. Written by",
             "# python3 mutants/run.py --write-seconds from the recorded results, which",
             "# take precedence over this file until then."]
    lines += [f"{key} {seconds[key]:.0f}"
              for key in sorted(seconds, key=lambda k: (-seconds[k], id_key(k)))]
    SECONDS.write_text("\n".join(lines) + "\n")
    print(f"mutants: {len(seconds)} rows in {SECONDS.name}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="units, separated by commas or spaces")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--ids", default="", help="row ids, separated by commas or spaces")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--no-first", action="store_true",
                        help="run every build in its usual order, ignoring first_builds.txt")
    mode = parser.add_mutually_exclusive_group()
    mode.add_argument("--list", action="store_true",
                      help="print the selected row ids, longest first")
    mode.add_argument("--record", action="store_true",
                      help="run the selected rows and keep their verdicts for --summary")
    mode.add_argument("--summary", action="store_true",
                      help="judge the kept verdicts of the selected rows")
    mode.add_argument("--write-first", action="store_true",
                      help="rewrite first_builds.txt from the kept results")
    mode.add_argument("--write-seconds", action="store_true",
                      help="rewrite seconds.txt from the kept results")
    args = parser.parse_args()

    rows = load(TABLE)
    units = set(u for u in re.split(r"[,\s]+", args.units) if u)
    if units:
        rows = [r for r in rows if r["unit"] in units]
    ids = set(i for i in re.split(r"[,\s]+", args.ids) if i)
    if ids:
        rows = [r for r in rows if r["id"] in ids]
    if not rows:
        print("mutants: no rows selected", file=sys.stderr if args.list else sys.stdout)
        sys.exit(1)
    if args.list:
        seconds = row_seconds()
        order = sorted(rows, key=lambda r: (r["id"] in seconds, -seconds.get(r["id"], 0)))
        print(" ".join(r["id"] for r in order))
        return
    if args.write_first:
        write_first(rows)
        return
    if args.write_seconds:
        write_seconds()
        return
    waived = {w["id"]: w["reason"] for w in load(WAIVERS)}
    proofs = {p["id"]: p for p in load(EQUIVALENT)}
    known = {k["id"]: k["reason"] for k in load(KNOWN)}
    if len(waived) > 2:
        sys.exit("mutants: more than two waivers")

    WORK.mkdir(parents=True, exist_ok=True)
    if args.record:
        # A row that ends without a verdict must not leave an older one
        for row in rows:
            (RESULTS / f"{row['id']}.json").unlink(missing_ok=True)
    first = {} if args.no_first else first_builds()
    results = []
    if args.summary:
        results = [recorded(row) for row in rows]
    else:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(run_one, row, args.timeout, proofs.get(row["id"]),
                                   first.get(row["id"]))
                       for row in rows]
            for future in concurrent.futures.as_completed(futures):
                results.append(future.result())
                if args.record:
                    record(results[-1])
    if args.record:
        # The summary judges the row, as for the top-level jobs
        for row, verdict, _, seconds, killer in results:
            via = f" by {killer}" if killer else ""
            print(f"mutant {row['id']}: {verdict}{via} {seconds:.0f} s")
        return

    results.sort(key=lambda item: item[0]["id"])
    # A listed survivor is an open known issue, not a waiver: it is reported
    # and counted apart, and a listed row that no longer survives fails, so
    # that the list is kept true.
    failed = 0
    listed = 0
    unparsed = []
    for row, verdict, log, seconds, killer in results:
        if verdict == "killed" and killer is None:
            unparsed.append(row["id"])
        if verdict == "missing":
            print(f"{row['id']} {row['unit']:<16} {row['file']}:{row['line']} "
                  f"missing (no recorded result)")
            failed += 1
            continue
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
        if row["id"] in proofs and log:
            print("    " + log.replace("; ", "\n    "))
        if not ok and row["id"] not in known:
            failed += 1
            if log and row["id"] not in proofs:
                print("    " + log.strip().replace("\n", "\n    ")[-800:])
    if unparsed:
        print(f"mutants: no killing build in the log of {' '.join(unparsed)}")
    print(f"mutants: {len(results) - failed - listed} passed, {failed} failed, "
          f"{listed} known issues")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
