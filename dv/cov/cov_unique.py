#!/usr/bin/env python3
# ============================================================================
# cov_unique.py : coverage points that only one run hits
# ============================================================================

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import cov_report  # noqa: E402


def run_points(path, root, modules):
    """RTL line and branch points and cover points of one run: those it hits
    and every one it holds"""
    hits = set()
    held = set()
    for name, line, column, kind, comment, _, count in cov_report.read_points(path, root):
        point = (kind if kind == "branch" else "line", name, line, column, comment)
        held.add(point)
        if count > 0:
            hits.add(point)
    for module in modules:
        for label, count in cov_report.cover_hits(path, module).items():
            point = ("cover", module, 0, "0", label)
            held.add(point)
            if count > 0:
                hits.add(point)
    return hits, held


def hit_points(path, root, modules):
    """points hit by one run"""
    return run_points(path, root, modules)[0]


def cpu_seconds(path):
    """user and system seconds from a run's time file, 0 when absent"""
    try:
        text = open(path).read()
    except OSError:
        return 0
    words = re.findall(r"(\d+) s (user|system)", text)
    return sum(int(value) for value, _ in words)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--cover-module", action="append", default=[])
    parser.add_argument("--keep", action="append", default=[])
    parser.add_argument("--chosen", action="append", default=[])
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()
    strays = sorted(set(args.keep + args.chosen) - set(args.runs))
    if strays:
        print(f"coverage: not in the run list: {' '.join(strays)}", file=sys.stderr)
        return 2

    hits = {}
    held = {}
    for run in args.runs:
        data = os.path.join(args.build, run, "coverage.dat")
        if not os.path.exists(data):
            print(f"coverage: {run}: no coverage.dat", file=sys.stderr)
            return 1
        hits[run], held[run] = run_points(data, args.root, args.cover_module)

    # Points of each run that no other run hits
    owners = {}
    for run, points in hits.items():
        for point in points:
            owners.setdefault(point, []).append(run)
    rows = []
    for run in args.runs:
        alone = [p for p in hits[run] if owners[p] == [run]]
        kinds = {kind: sum(1 for p in alone if p[0] == kind)
                 for kind in ("line", "branch", "cover")}
        seconds = cpu_seconds(os.path.join(args.build, run, "time"))
        rows.append((run, seconds, kinds))

    print(f"{'Run':<58} {'CPU s':>6} {'lines':>6} {'branches':>9} {'cover':>6}")
    print("-" * 89)
    for run, seconds, kinds in sorted(rows, key=lambda r: -r[1]):
        print(f"{run:<58} {seconds:>6} {kinds['line']:>6} {kinds['branch']:>9} "
              f"{kinds['cover']:>6}")
    idle = [r for r in rows if not any(r[2].values())]
    print(f"coverage: {len(idle)} of {len(rows)} runs hit no point of their own, "
          f"{sum(r[1] for r in idle)} CPU s")

    # Runs that can go together, the costliest first: a run goes when the
    # runs still kept hit every point that it hits and hold every point that
    # it holds, so that neither the hits nor the total of the report move.
    # The runs of --keep never go.
    seconds = {run: cost for run, cost, _ in rows}
    hit_count = {}
    held_count = {}
    for run in args.runs:
        for point in hits[run]:
            hit_count[point] = hit_count.get(point, 0) + 1
        for point in held[run]:
            held_count[point] = held_count.get(point, 0) + 1
    dropped = []
    for run in sorted(set(args.runs) - set(args.keep), key=lambda r: (-seconds[r], r)):
        if all(hit_count[p] > 1 for p in hits[run]) and \
           all(held_count[p] > 1 for p in held[run]):
            for point in hits[run]:
                hit_count[point] -= 1
            for point in held[run]:
                held_count[point] -= 1
            dropped.append(run)
    print(f"coverage: {len(dropped)} runs can go together without losing a point, "
          f"{sum(seconds[r] for r in dropped)} CPU s:")
    for run in dropped:
        print(f"  {run}")
    if not args.chosen:
        return 0

    # A chosen set must hit and hold what the whole list does
    chosen_hits = set().union(*(hits[run] for run in args.chosen))
    chosen_held = set().union(*(held[run] for run in args.chosen))
    all_hits = set(hit_count)
    all_held = set(held_count)
    print(f"{'Points':<13} {'all runs, hit / held':>22} {'chosen, hit / held':>22}")
    for kind, label in (("line", "line blocks"), ("branch", "branches"), ("cover", "cover points")):
        counts = [sum(1 for p in group if p[0] == kind)
                  for group in (all_hits, all_held, chosen_hits, chosen_held)]
        print(f"{label:<13} {counts[0]:>10} / {counts[1]:>9} {counts[2]:>10} / {counts[3]:>9}")
    lost = sorted((all_hits - chosen_hits) | (all_held - chosen_held), key=str)
    for point in lost:
        kind, name, line, column, comment = point
        state = "hit" if point in all_hits else "held"
        print(f"coverage: the chosen runs miss a point that another run {state}s: "
              f"{kind} {name}:{line}.{column} {comment}")
    spare = len(set(args.runs) - set(args.chosen))
    if lost:
        print(f"coverage: FAIL, {len(args.chosen)} chosen runs miss {len(lost)} "
              f"point{'' if len(lost) == 1 else 's'} of the other {spare}")
        return 1
    print(f"coverage: {len(args.chosen)} chosen runs hit and hold every point of all "
          f"{len(args.runs)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
