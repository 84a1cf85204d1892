#!/usr/bin/env python3
# ============================================================================
# gl_cells.py : cell models for the gate-level run from Liberty
# ============================================================================
# A cell that the libraries lack, or that holds a latch, a state table, a
# clear, a preset or an operator not handled here, fails the script rather
# than being left out of the models.

import argparse
import gzip
import re
import sys

# ============================================================================
# Liberty reader
# ============================================================================
GROUP = re.compile(r'^\s*(cell|pin|ff|latch|statetable|bus|bundle)\s*\(([^)]*)\)\s*\{')
ATTR = re.compile(r'^\s*([A-Za-z_]+)\s*:\s*"?([^";]*)"?\s*;')


def open_text(path):
    if path.endswith(".gz"):
        return gzip.open(path, "rt")
    return open(path)


def read_liberty(path, cells):
    """fills cells[name] with pins (name, direction, function) and the ff"""
    depth = 0
    cell = None
    cell_depth = 0
    group = None
    group_depth = 0
    with open_text(path) as handle:
        for line in handle:
            match = GROUP.match(line)
            if match:
                kind, args = match.group(1), match.group(2).strip().strip('"')
                if kind == "cell" and cell is None:
                    cell = {"name": args, "pins": {}, "ff": None, "other": []}
                    cell_depth = depth + 1
                elif cell is not None and group is None:
                    if kind == "pin":
                        group = ("pin", args)
                        cell["pins"][args] = {}
                    elif kind == "ff":
                        group = ("ff", args)
                        cell["ff"] = {"vars": [v.strip() for v in args.split(",")]}
                    else:
                        group = (kind, args)
                        cell["other"].append(kind)
                    group_depth = depth + 1
            elif cell is not None and group is not None and depth == group_depth:
                attr = ATTR.match(line)
                if attr:
                    key, value = attr.group(1), attr.group(2).strip()
                    if group[0] == "pin" and key in ("direction", "function"):
                        cell["pins"][group[1]][key] = value
                    elif group[0] == "ff" and key in ("clocked_on", "next_state",
                                                      "clear", "preset"):
                        cell["ff"][key] = value
            depth += line.count("{") - line.count("}")
            if group is not None and depth < group_depth:
                group = None
            if cell is not None and depth < cell_depth:
                cells.setdefault(cell["name"], cell)
                cell = None


# ============================================================================
# Expressions
# ============================================================================
TOKEN = re.compile(r"\s*([A-Za-z_][A-Za-z0-9_]*|[01]|[!*+^()])")


def to_verilog(expr, names, cell):
    """Liberty expression to Verilog, refusing what is not handled"""
    out = []
    pos = 0
    while pos < len(expr):
        if expr[pos].isspace():
            pos += 1
            continue
        match = TOKEN.match(expr, pos)
        if not match:
            sys.exit(f"gl_cells: {cell}: operator not handled in '{expr}'")
        token = match.group(1)
        pos = match.end()
        if token in names:
            out.append(names[token])
        elif token in ("0", "1"):
            out.append(f"1'b{token}")
        elif token in "!*+^()":
            out.append({"!": "~", "*": " & ", "+": " | ", "^": " ^ "}.get(token, token))
        else:
            sys.exit(f"gl_cells: {cell}: unknown name {token} in '{expr}'")
        # two names side by side would be an implicit AND
        if len(out) > 1 and out[-1][0].isalnum() and out[-2][-1].isalnum():
            sys.exit(f"gl_cells: {cell}: implicit AND not handled in '{expr}'")
    return "".join(out)


# ============================================================================
# Models
# ============================================================================
def model(cell):
    name = cell["name"]
    if cell["other"]:
        sys.exit(f"gl_cells: {name}: {', '.join(cell['other'])} not handled")
    pins = cell["pins"]
    inputs = [p for p, a in pins.items() if a.get("direction") == "input"]
    outputs = [p for p, a in pins.items() if a.get("direction") == "output"]
    if not outputs:
        sys.exit(f"gl_cells: {name}: no output pin")
    names = {p: p for p in inputs}
    body = []
    ff = cell["ff"]
    if ff:
        if "clear" in ff or "preset" in ff:
            sys.exit(f"gl_cells: {name}: ff with clear or preset not handled")
        state, state_neg = ff["vars"]
        clock = ff.get("clocked_on", "")
        if clock not in inputs:
            sys.exit(f"gl_cells: {name}: clock '{clock}' not handled")
        body.append(f"  reg {state};")
        body.append(f"  wire {state_neg} = ~{state};")
        body.append(f"  always @(posedge {clock}) {state} <= "
                    f"{to_verilog(ff['next_state'], names, name)};")
        names[state] = state
        names[state_neg] = state_neg
    for pin in outputs:
        function = pins[pin].get("function")
        if function is None:
            sys.exit(f"gl_cells: {name}: output {pin} has no function")
        body.append(f"  assign {pin} = {to_verilog(function, names, name)};")
    ports = ", ".join(outputs + inputs)
    lines = [f"module {name} ({ports});"]
    lines += [f"  output {p};" for p in outputs]
    lines += [f"  input {p};" for p in inputs]
    lines += body
    lines.append("endmodule")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--ignore", default="", help="regular expression of cells modelled elsewhere")
    parser.add_argument("--out", required=True)
    parser.add_argument("libs", nargs="+")
    args = parser.parse_args()

    cells = {}
    for path in args.libs:
        read_liberty(path, cells)

    instance = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_]*)\s+[\\A-Za-z_]")
    keywords = {"module", "endmodule", "input", "output", "inout", "wire", "assign", "reg"}
    used = set()
    defined = set()
    with open(args.netlist) as handle:
        for line in handle:
            match = instance.match(line)
            if match and match.group(1) == "module":
                defined.add(line.split()[1].split("(")[0])
            elif match and match.group(1) not in keywords:
                used.add(match.group(1))
    ignore = re.compile(args.ignore) if args.ignore else None
    used = sorted(c for c in used - defined if not (ignore and ignore.fullmatch(c)))
    missing = [c for c in used if c not in cells]
    if missing:
        sys.exit(f"gl_cells: cells not in the libraries: {' '.join(missing[:10])}")

    # Every model is built before the file is written, so a refused cell
    # leaves no partial file behind
    text = ["// Generated by tools/gl_cells.py from the Liberty files named below"]
    text += [f"//   {path}" for path in args.libs]
    text += ["`timescale 1ns/1ps", ""]
    for name in used:
        text += [model(cells[name]), ""]
    with open(args.out, "w") as handle:
        handle.write("\n".join(text))
    print(f"gl_cells: {len(used)} cell models in {args.out}")


if __name__ == "__main__":
    main()
