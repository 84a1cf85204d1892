#!/usr/bin/env python3
# ============================================================================
# cov_report.py : merge, annotate and summarize Verilator coverage
# ============================================================================

import argparse
import os
import re
import subprocess
import sys
import xml.etree.ElementTree as ET
from collections import defaultdict

KINDS = ("line", "branch", "all")


# ============================================================================
# Inputs
# ============================================================================
def parse_lines(text):
    """line numbers of a Verilator range list such as 46-47,50"""
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


def read_points(path, root):
    """coverage points of the RTL: (file, line, column, type, comment, lines, count)"""
    rtl = os.path.join(root, "rtl") + os.sep
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for raw in handle:
            if not raw.startswith("C '"):
                continue
            body, count = raw.rstrip("\n").rsplit(" ", 1)
            fields = {}
            for item in body[3:-1].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            name = os.path.realpath(fields.get("f", ""))
            if not name.startswith(rtl):
                continue
            kind = fields.get("t", "line")
            line = int(fields.get("l", "0"))
            span = parse_lines(fields["S"]) if "S" in fields else set()
            if kind == "line" and not span:
                span = {line}
            points.append((os.path.relpath(name, root), line, fields.get("n", "0"), kind,
                           fields.get("o", ""), span, int(count)))
    return points


def collapse(source, target):
    """fold the instances of each module together, so a point counts once"""
    counts = {}
    with open(source, encoding="utf-8", errors="replace") as handle:
        for raw in handle:
            if not raw.startswith("C '"):
                continue
            body, count = raw.rstrip("\n").rsplit(" ", 1)
            items = []
            for item in body[3:-1].split("\x01"):
                if not item or item.startswith("h\x02"):
                    continue
                # One name per source file and per module, whatever the build
                if item.startswith("f\x02"):
                    item = "f\x02" + os.path.realpath(item[2:])
                elif item.startswith("page\x02"):
                    item = item.split("__", 1)[0]
                items.append(item)
            key = "\x01" + "\x01".join(items)
            counts[key] = counts.get(key, 0) + int(count)
    with open(target, "w", encoding="utf-8") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key, count in counts.items():
            handle.write(f"C '{key}' {count}\n")


def failed_tests(path, run):
    """one line per failed test: test, build and the first line of its message"""
    try:
        root = ET.parse(path).getroot()
    except (OSError, ET.ParseError):
        return []
    lines = []
    for case in root.iter("testcase"):
        for tag in ("failure", "error"):
            node = case.find(tag)
            if node is None:
                continue
            text = (node.get("message") or node.text or "").strip().splitlines()
            lines.append(f"{run}: {case.get('classname')}.{case.get('name')}: "
                         f"{text[0] if text else tag}")
    return lines


def read_exclusions(path, root):
    """entries (file, lines or None, kind, reason); a bad entry stops the report"""
    entries = []
    errors = []
    if not os.path.exists(path):
        return entries, errors
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 3)
            if len(words) < 4 or words[2] not in KINDS:
                errors.append(f"{path}:{number}: needs FILE LINES KIND REASON")
                continue
            name, lines, kind, reason = words
            if lines == "*":
                span = None
            elif lines.startswith("/") and lines.endswith("/") and len(lines) > 2:
                span = match_lines(os.path.join(root, name), lines[1:-1])
            else:
                span = parse_lines(lines)
            entries.append((name, span, kind, reason, number))
    return entries, errors


def match_lines(path, pattern):
    """numbers of the source lines that match a pattern"""
    try:
        with open(path, encoding="utf-8") as handle:
            text = handle.read().splitlines()
    except OSError:
        return set()
    expression = re.compile(pattern)
    return {number for number, line in enumerate(text, 1) if expression.search(line)}


def excluded(entries, name, lines, kind, used):
    for entry in entries:
        ename, span, ekind, _, number = entry
        if ename != name or ekind not in (kind, "all"):
            continue
        if span is None or lines & span:
            used.add(number)
            return True
    return False


# ============================================================================
# Functional cover points
# ============================================================================
def cover_labels(path):
    """labels of the cover statements of the bind module, in file order"""
    pattern = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property\b")
    with open(path, encoding="utf-8") as handle:
        return [m.group(1) for m in map(pattern.match, handle) if m]


def cover_hits(path, module):
    """hit count of each cover point of one module, summed over instances
    and parameter sets (a parameterized module's page carries a suffix)"""
    page = f"v_user/{module}"
    hits = defaultdict(int)
    with open(path, encoding="utf-8", errors="replace") as handle:
        for raw in handle:
            if not raw.startswith("C '"):
                continue
            body, count = raw.rstrip("\n").rsplit(" ", 1)
            fields = dict(item.split("\x02", 1) for item in body[3:-1].split("\x01")
                          if "\x02" in item)
            if fields.get("page", "").split("__", 1)[0] == page:
                hits[fields.get("o", "")] += int(count)
    return hits


def read_waivers(path):
    """waived points with their reasons; a line without a reason is an error"""
    waivers = {}
    errors = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 1)
            if len(words) < 2:
                errors.append(f"{path}:{number}: needs POINT REASON")
                continue
            waivers[words[0]] = words[1]
    return waivers, errors


def cover_table(labels, hits, waivers):
    """report lines and failures of the cover points"""
    out = [f"{'Cover point':<32} {'hits':>10}   status", "-" * 60]
    failures = []
    for label in labels:
        name = label[2:]
        if label not in hits:
            out.append(f"{name:<32} {'-':>10}   not in the coverage data")
            failures.append(f"cover point {name} not in the coverage data")
        elif hits[label]:
            out.append(f"{name:<32} {hits[label]:>10}   hit")
        elif name in waivers:
            out.append(f"{name:<32} {0:>10}   waived: {waivers[name]}")
        else:
            out.append(f"{name:<32} {0:>10}   MISSED")
            failures.append(f"cover point {name} never hit")
    for name in sorted(set(waivers) - {label[2:] for label in labels}):
        failures.append(f"waiver names no cover point: {name}")
    for name in sorted(waivers):
        if hits.get("c_" + name):
            out.append(f"waiver unused: {name} was hit")
    hit = sum(1 for label in labels if hits.get(label))
    waived = sum(1 for label in labels if not hits.get(label) and label[2:] in waivers)
    out += ["-" * 60, f"{hit} of {len(labels)} cover points hit, {waived} waived"]
    return out, failures


# ============================================================================
# Figures
# ============================================================================
def tally(points, entries):
    """per file: line and branch hits and totals, and the missed items"""
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    for name, line, column, kind, comment, span, count in points:
        if kind == "branch":
            branch_hits[(name, line, column, comment, frozenset(span | {line}))] += count
        for number in span:
            line_hits[(name, number)] = max(line_hits[(name, number)], count)

    used = set()
    files = defaultdict(lambda: {"lines": [0, 0], "branches": [0, 0], "excluded": 0,
                                 "missed": []})
    for (name, number), count in sorted(line_hits.items()):
        record = files[name]
        if excluded(entries, name, {number}, "line", used):
            record["excluded"] += 1
            continue
        record["lines"][1] += 1
        if count:
            record["lines"][0] += 1
        else:
            record["missed"].append(f"{name}:{number} line")
    for (name, number, column, comment, lines), count in sorted(branch_hits.items(),
                                                                key=lambda item: item[0][:4]):
        record = files[name]
        if excluded(entries, name, lines, "branch", used):
            record["excluded"] += 1
            continue
        record["branches"][1] += 1
        if count:
            record["branches"][0] += 1
        else:
            record["missed"].append(f"{name}:{number}.{column} branch {comment}")
    return files, used


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


def row(label, lines, branches, excluded_count):
    return (f"{label:<40} {lines[0]:>6} /{lines[1]:>6} {percent(lines):6.1f}%   "
            f"{branches[0]:>6} /{branches[1]:>6} {percent(branches):6.1f}%   {excluded_count:>5}")


def summary(files, rtl_files):
    header = (f"{'RTL file':<40} {'lines hit / total':>23}   "
              f"{'branches hit / total':>23}   {'excl':>5}")
    out = [header, "-" * len(header)]
    units = defaultdict(lambda: [[0, 0], [0, 0], 0])
    total = [[0, 0], [0, 0], 0]
    for name in sorted(set(files) | set(rtl_files)):
        if name not in files:
            out.append(f"{name:<40} no coverage points")
            continue
        record = files[name]
        out.append(row(name, record["lines"], record["branches"], record["excluded"]))
        unit = name.split(os.sep)[1]
        for target in (units[unit], total):
            for index, key in enumerate(("lines", "branches")):
                target[index][0] += record[key][0]
                target[index][1] += record[key][1]
            target[2] += record["excluded"]
    out += ["", f"{'Unit':<40}", "-" * len(header)]
    for unit in sorted(units):
        out.append(row(f"rtl/{unit}", *units[unit]))
    out += ["-" * len(header), row("Total", *total)]
    return out, total


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--cover-source", action="append", required=True)
    parser.add_argument("--cover-module", action="append", required=True)
    parser.add_argument("--cover-waivers", required=True)
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    failures = []
    inputs = []
    for run in args.runs:
        status_file = os.path.join(args.build, run, "status")
        data = os.path.join(args.build, run, "coverage.dat")
        status = open(status_file).read().strip() if os.path.exists(status_file) else "missing"
        if status != "0":
            failures.append(f"{run}: status {status}, see {run}.log")
            failures += failed_tests(os.path.join(args.build, run, "results.xml"), run)
        if os.path.exists(data):
            inputs.append(data)
        else:
            failures.append(f"{run}: no coverage.dat")
    if not inputs:
        print("coverage: no coverage data")
        return 1

    # Merge and annotate
    merged = os.path.join(args.build, "merged.dat")
    modules = os.path.join(args.build, "modules.dat")
    annotated = os.path.join(args.build, "annotated")
    subprocess.run(["verilator_coverage", "--write", merged] + inputs, check=True)
    collapse(merged, modules)
    subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1",
                    modules], check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info",
                    os.path.join(args.build, "merged.info"), modules], check=True)

    # Summary
    entries, errors = read_exclusions(args.exclusions, args.root)
    points = read_points(merged, args.root)
    files, used = tally(points, entries)
    with open(os.path.join(args.root, "rtl", "ino_rxd.f")) as handle:
        rtl_files = [os.path.join("rtl", line.strip()) for line in handle
                     if line.strip().endswith(".sv")]
    lines, total = summary(files, rtl_files)
    for entry in entries:
        if entry[4] not in used:
            lines.append(f"exclusion unused: {args.exclusions}:{entry[4]} {entry[0]}")
    with open(os.path.join(args.build, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(args.build, "missed.txt"), "w") as handle:
        for name in sorted(files):
            for item in files[name]["missed"]:
                handle.write(item + "\n")
    print("\n".join(lines))
    print(f"coverage: {len(inputs)} of {len(args.runs)} builds merged into {merged}")
    print(f"coverage: annotated sources in {annotated}, missed items in "
          f"{os.path.join(args.build, 'missed.txt')}")

    # Slowest runs, from the times the rules recorded
    times = []
    for run in args.runs:
        path = os.path.join(args.build, run, "time")
        if os.path.exists(path):
            with open(path) as handle:
                text = handle.read().strip().splitlines()
            match = re.match(r"(\d+) s wall", text[-1]) if text else None
            if match:
                times.append((int(match.group(1)), run, text[-1]))
    if times:
        print()
        print("Slowest runs")
        for _, run, text in sorted(times, reverse=True)[:10]:
            print(f"  {run:<56} {text}")

    # Cover points over every run
    labels = []
    cover_failures = []
    for source in args.cover_source:
        found = cover_labels(source)
        if not found:
            cover_failures.append(f"no cover statements in {source}")
        labels += found
    hits = {}
    for module in args.cover_module:
        hits.update(cover_hits(merged, module))
    waivers, waiver_errors = read_waivers(args.cover_waivers)
    cover_lines, table_failures = cover_table(labels, hits, waivers)
    cover_failures += table_failures
    with open(os.path.join(args.build, "cover.txt"), "w") as handle:
        handle.write("\n".join(cover_lines) + "\n")
    print()
    print("\n".join(cover_lines))
    errors += waiver_errors
    failures += cover_failures

    # Verdict
    for message in errors + failures:
        print(f"coverage: FAIL {message}")
    low = [name for name, pair in (("line", total[0]), ("branch", total[1]))
           if percent(pair) < args.threshold]
    for name in low:
        print(f"coverage: FAIL {name} coverage below {args.threshold:.0f}%")
    return 1 if (errors or failures or low) else 0


if __name__ == "__main__":
    sys.exit(main())
