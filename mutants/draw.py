#!/usr/bin/env python3
# ============================================================================
# draw.py : draw mutant lines and faults for one unit
# ============================================================================
"""Draw mutant sites in the RTL of one unit and append them to the table.

A unit is a folder rtl/<unit>/ or, with --files, the files that a glob under
the repository matches (one file of a folder, for example). With --changed,
only the lines that git diff shows as added or changed since the given
commit are candidates, so that a draw in the lines of a feature stays
reproducible from the tree and the commit alone. Lines are drawn
with shuf from a fixed random source, half from control logic and half from
data logic, and each line gets the first operator of the fixed list below
that applies to it. Existing rows are never changed, and a unit name that
has been drawn once is never drawn again.
"""

import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list: (name, pattern, replacement), tried in order
OPERATORS = [
    ("eq-ne",      r"==",             "!="),
    ("ne-eq",      r"!=",             "=="),
    ("ge-gt",      r">=",             ">"),
    ("le-lt",      r"(?<![<])<=(?=\s*[^<])", None),
    ("and-or",     r"&&",             "||"),
    ("or-and",     r"\|\|",           "&&"),
    ("lt-le",      r"(?<![<])<(?![<=])", "<="),
    ("gt-ge",      r"(?<![>-])>(?![>=])", ">="),
    ("one-zero",   r"1'b1",           "1'b0"),
    ("zero-one",   r"1'b0",           "1'b1"),
    ("plus-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-plus", r"(?<=\s)-(?=\s)", "+"),
    ("bitand-or",  r"(?<=\s)&(?=\s)", "|"),
    ("bitor-and",  r"(?<=\s)\|(?=\s)", "&"),
    ("xor-xnor",   r"(?<=\s)\^(?=\s)", "~^"),
    ("not-drop",   r"!(?=[a-z_(])",   ""),
    ("shl-shr",    r"<<",             ">>"),
    ("shr-shl",    r">>>?",           "<<"),
]

# Second list, used only with --extra and only on lines that no operator of
# the fixed list takes, for new lines that hold too few fixed-list sites
EXTRA_OPERATORS = [
    ("if-negate",  r"\bif \((.*)\)(?=\s*begin)", r"if (!(\1))"),
    ("inv-drop",   r"~(?=[a-z_(])",   ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|start|done|busy|pending|first|last|en|"
    r"enable|req|ack|wr|rd|we|count|cnt|ptr|sel|flag|err|drop)\w*|_(valid|en|"
    r"ready|state|req|ack|ptr|cnt|count|busy|done|start|first|last|wr|rd|we)\b")
SKIP = re.compile(
    r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|"
    r"logic|typedef|function|endfunction|task|endtask|genvar|assert|assume|"
    r"cover|a_|c_|\$)")


def operator_for(text, extra=False):
    code = text.split("//")[0]
    for name, pattern, repl in OPERATORS + (EXTRA_OPERATORS if extra else []):
        if name == "le-lt":
            # a comparison, not a nonblocking assignment
            match = re.search(r"\(.*[^<]<=.*\)", code)
            if match and ("if" in code or "?" in code or "assign" in code):
                inner = match.group(0)
                new_inner = inner.replace("<=", "<", 1)
                return name, code.replace(inner, new_inner, 1)
            continue
        if re.search(pattern, code):
            return name, re.sub(pattern, repl, code, count=1)
    return None, None


def changed_lines(base, paths):
    """Line numbers of the working tree that git diff against base shows as
    added or changed, by file."""
    lines = {}
    for path in paths:
        rel = path.relative_to(ROOT).as_posix()
        out = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", "--no-color",
                              "--no-ext-diff", base, "--", rel],
                             capture_output=True, text=True, check=True)
        numbers = set()
        for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", out.stdout,
                                re.MULTILINE):
            first = int(hunk.group(1))
            count = 1 if hunk.group(2) is None else int(hunk.group(2))
            numbers.update(range(first, first + count))
        lines[rel] = numbers
    return lines


def candidates(paths, extra=False):
    rows = []
    in_assert = False
    for path in paths:
        lines = path.read_text().splitlines()
        for number, text in enumerate(lines, start=1):
            if "ifndef SYNTHESIS" in text:
                in_assert = True
            if in_assert:
                if "endif" in text:
                    in_assert = False
                continue
            if SKIP.match(text) or not text.strip():
                continue
            # a reset-polarity flip fails at the first cycle and says little
            if re.search(r"\bi_rst_n\b", text):
                continue
            if not re.search(r"(<=|=|\?|if\s*\()", text):
                continue
            name, new = operator_for(text, extra)
            if name is None:
                continue
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            rows.append((path.relative_to(ROOT).as_posix(), number, kind,
                         text.split("//")[0].rstrip(), new.rstrip()))
    return rows


def shuf(items, count, seed):
    if count <= 0 or not items:
        return []
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = Path("/tmp") / f"mutant-seed-{seed}"
    source.write_bytes((str(seed) * 4096).encode())
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input=text, capture_output=True, text=True, check=True)
    return [items[int(i)] for i in out.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("count", type=int)
    parser.add_argument("test")
    parser.add_argument("--files", default="",
                        help="glob under the repository, default rtl/<unit>/*.sv")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--extra", action="store_true",
                        help="also try the second operator list")
    parser.add_argument("--changed", default="",
                        help="commit: draw only lines added or changed since it")
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    removed_rows = []
    removed = ROOT / "mutants" / "removed.tsv"
    if removed.exists():
        with removed.open() as handle:
            removed_rows = list(csv.DictReader(handle, delimiter="\t"))
    if any(row["unit"] == args.unit for row in rows + removed_rows):
        sys.exit(f"draw: {args.unit} already drawn")

    pattern = args.files or f"rtl/{args.unit}/*.sv"
    paths = sorted(p for p in ROOT.glob(pattern) if p.suffix == ".sv")
    if not paths:
        sys.exit(f"draw: no RTL file matches {pattern}")
    # a line is drawn once: sites already in either table are left out
    drawn = {(row["file"], row["old"]) for row in rows + removed_rows}
    sites = [s for s in candidates(paths, args.extra) if (s[0], s[3].strip()) not in drawn]
    if args.changed:
        changed = changed_lines(args.changed, paths)
        sites = [s for s in sites if s[1] in changed[s[0]]]
    control = [s for s in sites if s[2] == "control"]
    data = [s for s in sites if s[2] == "data"]
    n_control = (args.count + 1) // 2
    picked = shuf(control, n_control, args.seed)
    picked += shuf(data, args.count - len(picked), args.seed + 1)

    # a unit short of data lines takes the rest from its control lines
    if len(picked) < args.count:
        rest = [s for s in control if s not in picked]
        picked += shuf(rest, args.count - len(picked), args.seed + 2)
    if len(picked) < args.count:
        sys.exit(f"draw: {pattern} holds only {len(picked)} sites")

    # numbers of rows that left the table are never reused
    used = [int(row["id"][1:]) for row in rows + removed_rows]
    next_id = max(used, default=0) + 1
    for path, number, kind, old, new in picked:
        rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "file": path,
                     "line": str(number), "kind": kind, "old": old.strip(),
                     "new": new.strip(), "test": args.test})
        next_id += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"draw: {len(picked)} rows added for {args.unit}")


if __name__ == "__main__":
    main()
