#!/usr/bin/env python3
"""Per-unit table from the reports that tools/synth.tcl writes.

Reads units.txt (one block per unit, with the worst setup path as gatesyn's
report_checks prints it) and cells.txt (report_cell_usage by module), and
prints one row per unit as a reStructuredText table. Any unit of the unit map,
block field or module section that is missing or cannot be read is an error.
"""

import argparse
import re
import sys


class ReportError(Exception):
    pass


def read_units(path):
    with open(path) as handle:
        lines = handle.read().splitlines()
    units = []
    unassigned = None
    index = 0
    while index < len(lines):
        line = lines[index]
        if line.startswith("#") or not line.strip():
            index += 1
            continue
        if line.startswith("unassigned "):
            unassigned = int(line.split()[1])
            index += 1
            continue
        if not line.startswith("unit "):
            raise ReportError(f"{path}:{index + 1}: expected a unit block, found {line!r}")
        name = line.split()[1]
        block = []
        index += 1
        while index < len(lines) and lines[index] != f"end {name}":
            block.append(lines[index])
            index += 1
        if index == len(lines):
            raise ReportError(f"{path}: unit {name} has no end line")
        index += 1
        units.append(parse_unit(name, block, path))
    if unassigned is None:
        raise ReportError(f"{path}: no count of unassigned endpoints")
    if unassigned:
        raise ReportError(f"{path}: {unassigned} endpoints or cells belong to no unit")
    if not units:
        raise ReportError(f"{path}: no unit blocks")
    return units


FIELDS = ("module", "registers", "macros", "endpoints")


def parse_unit(name, block, path):
    unit = {"name": name}
    rest = []
    for line in block:
        words = line.split()
        if len(words) == 2 and words[0] in FIELDS:
            unit[words[0]] = words[1]
        else:
            rest.append(line)
    for field in FIELDS:
        if field not in unit:
            raise ReportError(f"{path}: unit {name} lacks the field {field}")
    for field in ("registers", "macros", "endpoints"):
        unit[field] = int(unit[field])
    if unit["endpoints"] == 0:
        raise ReportError(f"{path}: unit {name} has no timed endpoint")
    unit.update(parse_path(name, rest, path))
    return unit


def parse_path(name, lines, path):
    text = "\n".join(lines)
    endpoint = re.search(r"^Endpoint (\S+), slack (-?[\d.]+)", text, re.M)
    startpoint = re.search(r"^Startpoint (\S+), ", text, re.M)
    slack = re.search(r"^\s+(-?[\d.]+)\s+slack \((met|violated)\)", text, re.M)
    if not (endpoint and startpoint and slack):
        raise ReportError(f"{path}: unit {name}: the path report cannot be read")
    if float(endpoint.group(2)) != float(slack.group(1)):
        raise ReportError(f"{path}: unit {name}: endpoint and path slack differ")
    start = cell_of(startpoint.group(1))
    cells = [match.group(1) for match in re.finditer(r"(\S+) -> \S+ \(\S+\)", text)]
    # The first row is the launching register or macro, which is no logic level
    if cells and cell_of(cells[0]) == start:
        cells = cells[1:]
    return {
        "slack": float(slack.group(1)),
        "start": short_name(start),
        "end": short_name(cell_of(endpoint.group(1))),
        "depth": len(cells),
    }


def cell_of(pin):
    """The cell of a pin; a port of the top has no slash and stays as it is."""
    return pin.rsplit("/", 1)[0] if "/" in pin else pin


def short_name(name):
    """Register names lose the cell kind that synthesis appends."""
    return re.sub(r"\$_[A-Z0-9_]+_$", "", name)


def read_cell_areas(path, top):
    """Area and instance count of every module variant in report_cell_usage."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    areas = {}
    children = {}
    module = None
    for line in lines:
        header = re.match(r"^=== (\S+) ===$", line)
        if header:
            module = header.group(1)
            if module == "design hierarchy":
                module = None
            else:
                children[module] = []
            continue
        if module is None:
            continue
        own = re.match(r"^\s+Chip area for module '\\?(\S+)': ([\d.]+)$", line)
        if own:
            if own.group(1) != module:
                raise ReportError(f"{path}: area line of {own.group(1)} inside {module}")
            areas[module] = float(own.group(2))
            continue
        child = re.match(r"^\s+(\d+)\s+-\s{3,}(\S+)$", line)
        if child:
            children[module].append((child.group(2), int(child.group(1))))
    for module in children:
        if module not in areas:
            raise ReportError(f"{path}: module {module} has no area line")
    if top not in areas:
        raise ReportError(f"{path}: no section for the top {top}")

    instances = {top: 1}
    pending = [top]
    while pending:
        parent = pending.pop()
        for child, count in children[parent]:
            if child not in areas:
                raise ReportError(f"{path}: submodule {child} of {parent} has no section")
            instances[child] = instances.get(child, 0) + count * instances[parent]
            pending.append(child)
    return areas, instances


def read_unit_map(path):
    names = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words and not words[0].startswith("#"):
                names.append(words[0])
    if not names:
        raise ReportError(f"{path}: no units")
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("units", help="units.txt of tools/synth.tcl")
    parser.add_argument("cells", help="cells.txt of tools/synth.tcl")
    parser.add_argument("unit_map", help="the unit map that synth.tcl was given")
    parser.add_argument("--top-unit", default="top", help="the unit whose module is the top")
    args = parser.parse_args()

    try:
        units = read_units(args.units)
        expected = read_unit_map(args.unit_map)
        found = [unit["name"] for unit in units]
        if found != expected:
            missing = [name for name in expected if name not in found]
            raise ReportError(f"{args.units}: units {', '.join(missing) or 'out of order'} missing against {args.unit_map}")
        top = next(unit["module"] for unit in units if unit["name"] == args.top_unit)
        areas, instances = read_cell_areas(args.cells, top)
        for unit in units:
            module = unit["module"]
            pattern = re.escape(module) + r"(__[0-9a-f]+)?(\$\d+)?"
            variants = [name for name in areas if re.fullmatch(pattern, name)]
            if not variants:
                raise ReportError(f"{args.cells}: no section for module {module}")
            unit["instances"] = sum(instances.get(name, 0) for name in variants)
            unit["area"] = sum(areas[name] * instances.get(name, 0) for name in variants)
            if unit["instances"] == 0:
                raise ReportError(f"{args.cells}: module {module} is never instantiated")
    except (OSError, ReportError, ValueError, StopIteration) as error:
        print(f"synth_table: {error}", file=sys.stderr)
        return 1

    header = ("unit", "instances", "worst slack (ps)", "startpoint", "endpoint", "depth", "area (um2)", "macros")
    rows = [
        (
            unit["name"],
            str(unit["instances"]),
            f"{unit['slack']:.1f}",
            unit["start"],
            unit["end"],
            str(unit["depth"]),
            f"{unit['area']:.1f}",
            str(unit["macros"]),
        )
        for unit in units
    ]
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    print("  ".join(text.ljust(width) for text, width in zip(header, widths)).rstrip())
    print(rule)
    for row in rows:
        print("  ".join(text.ljust(width) for text, width in zip(row, widths)).rstrip())
    print(rule)
    failing = [unit["name"] for unit in units if unit["slack"] < 0]
    print(f"\n{len(failing)} of {len(units)} units miss the clock" + (f": {', '.join(failing)}" if failing else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
