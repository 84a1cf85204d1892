#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : layout figures and targets of each layout
# ============================================================================

import argparse
import math
import pathlib
import sys

CORNERS = ("WC", "BC")
SLACKS = ("setup_ws", "setup_tns", "hold_ws", "hold_tns")
COUNTS = ("cells", "macros", "tap_cells", "routed_nets", "unrouted_nets", "drc_violations")
AREAS = ("core_area", "cell_area", "utilization")


class ReportError(Exception):
    pass


# ============================================================================
# Parsing
# ============================================================================
def read_figures(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        name = words[0]
        try:
            if name in SLACKS and len(words) == 3 and words[1] in CORNERS:
                # An unconstrained design reports an infinite slack
                slack = float(words[2])
                if not math.isfinite(slack) or abs(slack) >= 1e29:
                    raise ValueError
                figures[(name, words[1])] = slack
            elif name in AREAS and len(words) == 2:
                figures[name] = float(words[1])
            elif name in COUNTS and len(words) == 2:
                figures[name] = int(words[1])
            elif name == "marker_category":
                continue
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'") from None

    needed = [(name, corner) for name in SLACKS for corner in CORNERS]
    needed += list(AREAS) + list(COUNTS)
    missing = [str(key) for key in needed if key not in figures]
    if missing:
        raise ReportError(f"{path}: no figure for {', '.join(missing)}")
    return figures


# ============================================================================
# Targets
# ============================================================================
def misses(figures):
    found = []
    if figures["unrouted_nets"] != 0:
        found.append(f"{figures['unrouted_nets']} unrouted nets")
    if figures["drc_violations"] != 0:
        found.append(f"{figures['drc_violations']} router DRC violations")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = figures[(f"{kind}_ws", corner)]
            if slack < 0:
                found.append(f"{kind} slack {slack:.2f} ps at {corner}")
    return found


def print_layout(name, figures):
    print(f"layout {name}")
    print(f"  {'corner':<8} {'setup WS':>10} {'setup TNS':>11} {'hold WS':>10} {'hold TNS':>11}  (ps)")
    for corner in CORNERS:
        print(f"  {corner:<8} {figures[('setup_ws', corner)]:>10.2f} "
              f"{figures[('setup_tns', corner)]:>11.2f} "
              f"{figures[('hold_ws', corner)]:>10.2f} "
              f"{figures[('hold_tns', corner)]:>11.2f}")
    print(f"  core area        {figures['core_area']:>12,.1f} um2")
    print(f"  cell area        {figures['cell_area']:>12,.1f} um2")
    print(f"  utilization      {figures['utilization']:>12.1f} %")
    print(f"  cells            {figures['cells']:>12,}")
    print(f"  macros           {figures['macros']:>12,}")
    print(f"  tap cells        {figures['tap_cells']:>12,}")
    print(f"  routed nets      {figures['routed_nets']:>12,}")
    print(f"  unrouted nets    {figures['unrouted_nets']:>12,}")
    print(f"  DRC violations   {figures['drc_violations']:>12,}")


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description="Prints the figures of each layout and "
                                     "fails on a missed target.")
    parser.add_argument("--build", required=True, type=pathlib.Path,
                        help="work folder of the flow")
    parser.add_argument("layouts", nargs="+")
    args = parser.parse_args()

    failed = []
    for name in args.layouts:
        path = args.build / "reports" / "asap7" / name / "base" / "6_figures.rpt"
        try:
            figures = read_figures(path)
        except ReportError as error:
            print(f"layout {name}: FAIL, {error}")
            failed.append(name)
            continue
        print_layout(name, figures)
        found = misses(figures)
        for miss in found:
            print(f"  missed: {miss}")
        print(f"  result: {'FAIL' if found else 'pass'}")
        if found:
            failed.append(name)

    if failed:
        print(f"pnr: {len(failed)} of {len(args.layouts)} layouts failed: {' '.join(failed)}")
        return 1
    print(f"pnr: {len(args.layouts)} layouts passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
