#!/usr/bin/env python3
# ============================================================================
# check_synth.py : pass or fail one synthesis build by its reports
# ============================================================================

import argparse
import os
import re
import sys

NUMBER = r"-?\d+(?:\.\d+)?"
SUMMARY_KEYS = ("top", "parameters", "worst_setup_slack", "total_negative", "tmr_copies_kept")


# ============================================================================
# Readers
# ============================================================================
def read_lines(path, errors):
    """lines of a report, or None with an error if it is missing or empty"""
    if not os.path.isfile(path):
        errors.append(f"{path}: missing")
        return None
    with open(path, encoding="utf-8") as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip()]
    if not lines:
        errors.append(f"{path}: empty")
        return None
    return lines


def check_summary(path, errors):
    lines = read_lines(path, errors)
    if lines is None:
        return None
    values = {}
    for line in lines:
        match = re.fullmatch(r"(\w+)\s*(.*)", line)
        if not match or match.group(1) not in SUMMARY_KEYS or match.group(1) in values:
            errors.append(f"{path}: unparsed line '{line}'")
            continue
        values[match.group(1)] = match.group(2).strip()
    for key in SUMMARY_KEYS:
        if key not in values:
            errors.append(f"{path}: no {key} line")
    for key in ("worst_setup_slack", "total_negative"):
        if key in values and not re.fullmatch(NUMBER, values[key]):
            errors.append(f"{path}: {key} is '{values[key]}', not a number")
    if values.get("tmr_copies_kept") not in (None, "yes"):
        errors.append(f"{path}: TMR copies merged or removed ({values['tmr_copies_kept']})")
    if re.fullmatch(NUMBER, values.get("worst_setup_slack", "")):
        if float(values["worst_setup_slack"]) < 0:
            errors.append(f"{path}: worst setup slack {values['worst_setup_slack']} ps")
    return values


def check_rows(path, header, row, units, errors):
    """rows of a per-unit report, one for each unit and in no other form"""
    lines = read_lines(path, errors)
    if lines is None:
        return {}
    if lines[0].split() != header:
        errors.append(f"{path}: unparsed header '{lines[0]}'")
    rows = {}
    for line in lines[1:]:
        match = re.fullmatch(row, line)
        if not match:
            errors.append(f"{path}: unparsed line '{line}'")
            continue
        rows[match.group(1)] = match
    for name in units:
        if name not in rows:
            errors.append(f"{path}: no row for unit {name}")
    for name in rows:
        if name not in units and name != "design":
            errors.append(f"{path}: row for unknown unit {name}")
    return rows


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", required=True, help="NAME=PATTERN words of the timed units")
    parser.add_argument("build", help="folder of the build's reports")
    args = parser.parse_args()

    units = [word.split("=", 1)[0] for word in args.units.split()]
    errors = []
    if not units:
        errors.append("no units given")

    summary = check_summary(os.path.join(args.build, "summary.txt"), errors)

    timing_path = os.path.join(args.build, "units.rpt")
    timing = check_rows(
        timing_path,
        ["unit", "slack", "endpoint", "startpoint"],
        rf"(\w+)\s+({NUMBER})\s+(\S+)\s+(\S+)",
        units,
        errors,
    )
    for name, match in timing.items():
        if float(match.group(2)) < 0:
            errors.append(f"{timing_path}: {name} slack {match.group(2)} ps at {match.group(3)}")

    area_path = os.path.join(args.build, "units_area.rpt")
    area = check_rows(
        area_path,
        ["unit", "cells", "registers", "area"],
        rf"(\w+)\s+(\d+)\s+(\d+)\s+({NUMBER})",
        units,
        errors,
    )
    if area and "design" not in area:
        errors.append(f"{area_path}: no design row")

    # Triplicated bits kept in each copy, by unit: every copy of every unit
    # kept whole, and the same count in all three
    tmr_path = os.path.join(args.build, "tmr_units.rpt")
    tmr = check_rows(
        tmr_path,
        ["unit", "copy_0", "copy_1", "copy_2", "not_kept"],
        r"(\w+)\s+(\d+)\s+(\d+)\s+(\d+)\s+(\d+)",
        units,
        errors,
    )
    if tmr and "design" not in tmr:
        errors.append(f"{tmr_path}: no design row")
    for name, match in tmr.items():
        copies = [int(match.group(k)) for k in (2, 3, 4)]
        if len(set(copies)) != 1 or int(match.group(5)) != 0:
            errors.append(f"{tmr_path}: {name} copies kept {copies}, {match.group(5)} bits not kept")
    if "design" in tmr and int(tmr["design"].group(2)) == 0:
        errors.append(f"{tmr_path}: no triplicated bit in the design")

    if summary is not None and not errors:
        print(
            f"synth-check: pass, worst setup slack {summary['worst_setup_slack']} ps, "
            f"total negative slack {summary['total_negative']} ps, {len(units)} units timed, "
            f"TMR copies kept"
        )
        print("synth-check: triplicated bits kept in each copy")
        for name in units + ["design"]:
            print(f"  {name:<16} {int(tmr[name].group(2)):>8}")
        return 0
    for error in errors:
        print(f"synth-check: {error}", file=sys.stderr)
    print(f"synth-check: fail, {len(errors)} findings", file=sys.stderr)
    return 1


if __name__ == "__main__":
    sys.exit(main())
