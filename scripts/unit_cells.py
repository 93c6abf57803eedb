#!/usr/bin/env python3
import argparse
import re
import sys

UNITS = [
    "tq_csr",
    "tq_cmd_tap",
    "tq_faw_track",
    "tq_gate",
    "tq_ref_guard",
    "tq_act_budget",
    "tq_tenant",
    "tq_cas_limit",
    "tq_cap_loop",
    "tq_pool",
    "tq_telem",
    "tq_energy_est",
    "tq_thermal",
    "tq_stats",
]
CONTAINERS = {"tq_decide"}  # hold units, their own cells count as glue
SPLIT_PARENT = "tq_ref_guard"
SPLIT_CHILD = "tq_ref_raa"  # RAA counters, listed apart from the rest of the guard

NUMBER = r"[0-9]+(?:\.[0-9]+)?(?:[eE][+-]?[0-9]+)?"
SECTION = re.compile(r"^=== (.+) ===$")
ROW = re.compile(rf"^(?P<count>[0-9]+|-)\s+(?P<area>{NUMBER}|-)\s+(?P<label>\S.*)$")
SUMMARY_LABELS = {
    "wires", "wire bits", "public wires", "public wire bits", "ports", "port bits",
    "memories", "memory bits", "processes",
}
FIXED_LINES = [
    re.compile(r"^[0-9]+(?:\.[0-9]+)*\. Printing statistics\.$"),
    re.compile(r"^\+-+(Local )?Count(,)? (excluding|including) submodules\.$"),
    re.compile(r"^\|\s+\+-(Local )?Area(,)? (excluding|including) submodules\.$"),
    re.compile(r"^\|\s+\|$"),
    re.compile(rf"^Chip area for (top )?module '\\\S+': {NUMBER}$"),
    re.compile(rf"^of which used for sequential elements: {NUMBER} \((?:{NUMBER}|-?nan)%\)$"),
]


class StatError(Exception):
    pass


def parse(path):
    """Returns ({module: local cells}, {module: [(count, child)]}, design total)."""
    local = {}
    children = {}
    design_total = None
    module = None
    part = None  # summary, cells or submodules inside a module section
    cell_sum = 0
    with open(path, encoding="utf-8") as report:
        lines = report.read().splitlines()
    for number, raw in enumerate(lines, 1):
        line = raw.strip()
        if not line or any(pattern.match(line) for pattern in FIXED_LINES):
            continue
        section = SECTION.match(line)
        if section:
            if module is not None and cell_sum != local.get(module):
                raise StatError(f"{path}:{number}: cell types of {module} do not add up")
            module = None if section.group(1) == "design hierarchy" else section.group(1)
            if module is not None:
                if module in local:
                    raise StatError(f"{path}:{number}: module {module} listed twice")
                local[module] = 0  # yosys leaves out the cells line of an empty module
                children[module] = []
            part = "summary"
            cell_sum = 0
            continue
        row = ROW.match(line)
        if not row or part is None:
            raise StatError(f"{path}:{number}: cannot parse: {raw}")
        label = row.group("label")
        count = row.group("count")
        if label in SUMMARY_LABELS:
            continue
        if label == "cells":
            if module is None:
                design_total = int(count)
            else:
                local[module] = int(count)
            part = "cells"
        elif label == "submodules":
            part = "submodules"
        elif module is None:
            continue  # the hierarchy tree and the design-wide cell types repeat the sections
        elif part == "cells" and row.group("area") != "-" and count != "-":
            cell_sum += int(count)
        elif part == "submodules" and row.group("area") == "-" and count != "-":
            children[module].append((int(count), label))
        else:
            raise StatError(f"{path}:{number}: cannot parse: {raw}")
    if module is not None and cell_sum != local.get(module):
        raise StatError(f"{path}: cell types of {module} do not add up")
    if design_total is None:
        raise StatError(f"{path}: no design hierarchy total")
    return local, children, design_total


def kind(module):
    return module.split("$", 1)[0]


def breakdown(path, top):
    local, children, design_total = parse(path)

    # Cells of a module and everything below it, or only of the modules of one kind in it
    def total(module, only=None, trail=()):
        if module not in local:
            raise StatError(f"{path}: module {module} has no section")
        if module in trail:
            raise StatError(f"{path}: module {module} instantiates itself")
        inside = only is None or kind(module) == only
        return (local[module] if inside else 0) + sum(
            n * total(child, None if inside else only, trail + (module,))
            for n, child in children[module])

    if top not in local:
        raise StatError(f"{path}: no section for the top module {top}")
    found = {}
    glue = local[top]
    pending = list(children[top])
    while pending:
        n, child = pending.pop(0)
        if kind(child) in CONTAINERS:
            glue += n * local[child]
            pending += [(n * m, grandchild) for m, grandchild in children[child]]
        else:
            found.setdefault(kind(child), []).append((n, child))
    missing = [unit for unit in UNITS if unit not in found]
    if missing:
        raise StatError(f"{path}: no instance of {', '.join(missing)} under {top}")

    rows = []
    for unit in UNITS + sorted(set(found) - set(UNITS)):
        cells = sum(n * total(child) for n, child in found[unit])
        if unit == SPLIT_PARENT:
            split = sum(n * total(child, SPLIT_CHILD) for n, child in found[unit])
            if split == 0:
                raise StatError(f"{path}: no {SPLIT_CHILD} under {unit}")
            rows.append((f"{unit} without RAA counters", cells - split))
            rows.append((f"{unit} RAA counters ({SPLIT_CHILD})", split))
        else:
            rows.append((unit, cells))
    rows.append((f"glue ({top} and {', '.join(sorted(CONTAINERS))})", glue))

    whole = total(top)
    listed = sum(cells for _, cells in rows)
    if listed != whole or whole != design_total:
        raise StatError(f"{path}: units add up to {listed}, {top} to {whole}, "
                        f"the design total is {design_total}")
    return rows, whole


def main():
    parser = argparse.ArgumentParser(
        description="Cells per unit from the yosys stat -top report of the hierarchical synthesis. "
        "A unit counts its own cells and those of every module below it, and the cells left in "
        "the top module are listed as glue.")
    parser.add_argument("stat", help="stat.txt of the hierarchical synthesis")
    parser.add_argument("--top", default="tq_top")
    args = parser.parse_args()

    try:
        rows, whole = breakdown(args.stat, args.top)
    except (OSError, StatError) as error:
        print(f"unit_cells: {error}", file=sys.stderr)
        return 1

    width = max(len(name) for name, _ in rows)
    print(f"{'unit':<{width}}  {'cells':>8}  {'share':>6}")
    for name, cells in rows:
        print(f"{name:<{width}}  {cells:>8}  {100.0 * cells / whole:>5.1f}%")
    print(f"{'total':<{width}}  {whole:>8}  {100.0:>5.1f}%")
    return 0


if __name__ == "__main__":
    sys.exit(main())
