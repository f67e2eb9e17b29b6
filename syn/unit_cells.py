#!/usr/bin/env python3
# =============================================================================
# unit_cells.py : cells and registers of each unit in a flat netlist
# =============================================================================
"""Count the cells of a flat gate-level netlist by unit instance.

usage: unit_cells.py NETLIST UNITS PARTS

A unit instance is the first instance named u_* below the top, or below an
eye, as in the synthesis reports, and a part is an instance named u_* one
level below a unit. UNITS gets one line for each unit and PARTS one for each
part, with the cells, registers and macros of each.

Registers and macros keep their hierarchical names, so they are counted
exactly. An unnamed gate takes the instance of the net it drives where that
net keeps a name, and otherwise the instance of the nearest named cell or
net that it feeds, found by a breadth-first walk back from them, so a gate
shared by two instances counts once, in the nearer one.
"""

import collections
import re
import sys

OUTPUT_PINS = {"Y", "QN", "Q", "CON", "SN", "H", "L", "rdata_out"}
REGISTER = re.compile(r"^DFF")
MACRO = re.compile(r"^fake")
CELL_LINE = re.compile(r"^  (\S+) (\\\S+ |\S+) \($")
PIN_LINE = re.compile(r"^\s+\.(\w+)\((.*?)\),?$")
UNNAMED = re.compile(r"^_\d+_$")
TOP = "(top)"
KEYWORDS = {"module", "input", "output", "inout", "wire"}


# -----------------------------------------------------------------------------
# Instance paths
# -----------------------------------------------------------------------------
def instance_of(name):
    """Path of the innermost u_* instance that holds a cell or net."""
    parts = name.split("/")[0].split(".")
    last = 0
    for index, part in enumerate(parts[:-1]):
        if part.startswith("u_") and part != "u_eye":
            last = index + 1
    return ".".join(parts[:last]) if last else TOP


def cut(path, levels):
    """The path up to its unit, and to as many u_* levels below it."""
    if path == TOP:
        return TOP
    parts = path.split(".")
    found = -1
    for index, part in enumerate(parts):
        if part.startswith("u_") and part != "u_eye":
            found += 1
            if found == levels:
                return ".".join(parts[:index + 1])
    return path


def net_names(text):
    text = text.strip()
    if text.startswith("{"):
        text = text[1:-1]
    return [word.strip() for word in text.split(",") if word.strip() and "'" not in word]


# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------
def read(netlist):
    net_id = {}
    net_path = []
    kinds = []
    paths = []
    inputs = []
    driver = {}

    def net(name):
        index = net_id.get(name)
        if index is None:
            index = len(net_path)
            net_id[name] = index
            bare = name.lstrip("\\").strip()
            net_path.append(None if UNNAMED.match(bare) or "." not in bare else instance_of(bare))
        return index

    cell = None
    with open(netlist) as channel:
        for line in channel:
            if cell is None:
                match = CELL_LINE.match(line)
                if match and match.group(1) not in KEYWORDS:
                    cell_type = match.group(1)
                    name = match.group(2).lstrip("\\").strip()
                    cell = len(paths)
                    kinds.append("register" if REGISTER.match(cell_type) else
                                 "macro" if MACRO.match(cell_type) else "gate")
                    paths.append(None if UNNAMED.match(name) else instance_of(name))
                    inputs.append([])
                continue
            if line.startswith("  );"):
                cell = None
                continue
            match = PIN_LINE.match(line)
            if not match:
                continue
            pin, text = match.groups()
            ids = [net(name) for name in net_names(text)]
            if pin in OUTPUT_PINS:
                for index in ids:
                    driver[index] = cell
                    if paths[cell] is None and net_path[index] is not None:
                        paths[cell] = net_path[index]
            else:
                inputs[cell].extend(ids)
    if cell is not None:
        sys.exit(f"unit_cells: {netlist} ends inside a cell")
    return kinds, paths, inputs, driver


def main():
    if len(sys.argv) != 4:
        sys.exit(__doc__)
    kinds, paths, inputs, driver = read(sys.argv[1])
    if not paths:
        sys.exit(f"unit_cells: no cells in {sys.argv[1]}")

    # Walk back from every cell that has an instance, nearest first
    queue = collections.deque(index for index, path in enumerate(paths) if path is not None)
    while queue:
        index = queue.popleft()
        for net_index in inputs[index]:
            source = driver.get(net_index)
            if source is not None and paths[source] is None:
                paths[source] = paths[index]
                queue.append(source)

    for output, levels in ((sys.argv[2], 0), (sys.argv[3], 1)):
        counts = collections.defaultdict(collections.Counter)
        for kind, path in zip(kinds, paths):
            key = cut(path or TOP, levels)
            counts[key]["cells"] += 1
            counts[key][kind] += 1
        with open(output, "w") as channel:
            print("# instance cells registers macros", file=channel)
            for key in sorted(counts):
                count = counts[key]
                print(key, count["cells"], count["register"], count["macro"], file=channel)
            print("total", len(kinds), kinds.count("register"), kinds.count("macro"), file=channel)


if __name__ == "__main__":
    main()
