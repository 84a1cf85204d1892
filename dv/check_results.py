#!/usr/bin/env python3
# ============================================================================
# check_results.py : verdict of one cocotb results file
# ============================================================================
"""Print the pass and fail counts of a cocotb results file and exit non-zero
unless it ran at least one test, every failure is listed in the known-issues
file, the simulator exited cleanly and every required file exists.

Usage: check_results.py TAG RESULTS STATUS [--known FILE] [--require FILE]
"""

import argparse
import os
import sys
import xml.etree.ElementTree as ET


def load_known(path):
    known = {}
    if path:
        with open(path) as handle:
            for line in handle:
                words = line.split(None, 1)
                if words and not words[0].startswith("#"):
                    known[words[0]] = words[1].strip() if len(words) > 1 else ""
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tag")
    parser.add_argument("results")
    parser.add_argument("status", type=int)
    parser.add_argument("--known", default="")
    parser.add_argument("--require", action="append", default=[])
    parser.add_argument("--assertions", type=int, default=0,
                        help="concurrent assertion failures the simulator reported")
    args = parser.parse_args()
    tag = args.tag

    known = load_known(args.known)
    try:
        root = ET.parse(args.results).getroot()
    except (OSError, ET.ParseError) as exc:
        print(f"{tag}: no results file ({exc})")
        sys.exit(1)

    cases = list(root.iter("testcase"))
    failing = [c for c in cases
               if c.find("failure") is not None or c.find("error") is not None]
    name = lambda c: f"{c.get('classname')}.{c.get('name')}"
    bad = [c for c in failing if name(c) not in known]
    for case in failing:
        if name(case) in known:
            print(f"{tag}: known issue {name(case)}: {known[name(case)]}")
        else:
            print(f"{tag}: FAIL {name(case)}")
    # A failed assertion fails the run, whichever test it fired in
    if args.assertions:
        print(f"{tag}: FAIL {args.assertions} concurrent assertion failures")
    failed = len(bad) + (1 if args.assertions else 0)
    print(f"{tag}: {len(cases) - len(failing)} passed, {failed} failed"
          + (f", {len(failing) - len(bad)} known issues" if len(failing) > len(bad) else ""))

    missing = [path for path in args.require if not os.path.exists(path)]
    if args.status != 0:
        print(f"{tag}: simulator exit status {args.status}")
    for path in missing:
        print(f"{tag}: no {os.path.basename(path)}")
    sys.exit(1 if (not cases or bad or args.assertions or args.status != 0 or missing)
             else 0)


if __name__ == "__main__":
    main()
