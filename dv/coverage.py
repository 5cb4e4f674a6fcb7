#!/usr/bin/env python3
"""Merge the Verilator coverage files of a test run and report lines, branches and cover points."""
import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TARGET = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")
# Cover points that every coverage run must collect and hit: file and name
REQUIRED_COVERS = [
    ("rtl/node/lnc_l2_decide.sv", "cover_fill_exclusive_install"),
]


def read_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT.match(line)
            if not match:
                sys.exit(f"{path}:{number}: unreadable coverage line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def source_lines(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def relative(path):
    return os.path.relpath(os.path.normpath(os.path.join(ROOT, path)), ROOT)


def checking_lines(path):
    """Lines between `ifndef SYNTHESIS and its `endif: assertions and their
    helpers, which are not built into the chip"""
    excluded = set()
    depth = 0
    inside = False
    with open(os.path.join(ROOT, path)) as handle:
        for number, line in enumerate(handle, 1):
            word = line.strip()
            if word.startswith("`ifndef SYNTHESIS") and not inside:
                inside, depth = True, 0
            elif inside and word.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif inside and word.startswith("`endif"):
                if depth == 0:
                    inside = False
                else:
                    depth -= 1
            if inside:
                excluded.add(number)
    return excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", help="folder of the coverage files, one a test")
    args = parser.parse_args()

    inputs = sorted(glob.glob(os.path.join(args.folder, "*.dat")))
    inputs = [path for path in inputs if os.path.basename(path) != "merged.dat"]
    if not inputs:
        sys.exit(f"no coverage files in {args.folder}")
    merged = os.path.join(args.folder, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + inputs, check=True)

    # Each point counts once, hit if any instance of its module hit it
    lines = {}
    branches = {}
    covers = {}
    excluded = {}
    for fields in read_points(merged):
        path = relative(fields.get("f", ""))
        kind = fields.get("t", "")
        if kind == "user":
            name = fields.get("o", "?")
            covers[(path, name)] = covers.get((path, name), 0) + fields["count"]
            continue
        if not path.startswith("rtl/"):
            continue
        if path not in excluded:
            excluded[path] = checking_lines(path)
        spans = source_lines(fields.get("S", fields.get("l", "")))
        if spans and spans <= excluded[path]:
            continue
        key = (path, fields.get("l"), fields.get("n"), fields.get("o"), kind)
        hit = fields["count"] > 0
        # A case item is a branch, although Verilator files it with the lines
        if kind == "branch" or fields.get("o") == "case":
            branches[key] = branches.get(key, False) or hit
        # The lines of a point are those of its block or branch arm
        if kind in ("line", "branch"):
            for number in spans - excluded[path]:
                lines[(path, number)] = lines.get((path, number), False) or hit

    def table(counts, unit_of):
        result = {}
        for key, hit in counts.items():
            unit = unit_of(key[0])
            total, covered = result.get(unit, (0, 0))
            result[unit] = (total + 1, covered + (1 if hit else 0))
        return result

    report = []
    units = sorted({os.path.dirname(path) for path, _ in lines} | {os.path.dirname(key[0]) for key in branches})
    line_units = table(lines, os.path.dirname)
    branch_units = table(branches, os.path.dirname)
    line_files = table(lines, lambda path: path)
    branch_files = table(branches, lambda path: path)

    report.append(f"Coverage of {len(inputs)} tests, target {TARGET:.0f}% of lines and branches")
    report.append("Lines inside `ifndef SYNTHESIS (assertions and their helpers) are left out.")
    report.append("")
    report.append(f"{'unit or file':52s} {'lines':>17s} {'branches':>17s}")

    def row(name, line_count, branch_count):
        line_total, line_hit = line_count
        branch_total, branch_hit = branch_count
        return (f"{name:52s} {line_hit:6d}/{line_total:<6d}{percent(line_hit, line_total):5.1f}%"
                f"{branch_hit:7d}/{branch_total:<6d}{percent(branch_hit, branch_total):5.1f}%")

    for unit in units:
        report.append(row(unit, line_units.get(unit, (0, 0)), branch_units.get(unit, (0, 0))))
        for path in sorted({key for key in line_files if os.path.dirname(key) == unit}):
            report.append(row("  " + os.path.basename(path), line_files.get(path, (0, 0)),
                              branch_files.get(path, (0, 0))))
    total_lines = (len(lines), sum(lines.values()))
    total_branches = (len(branches), sum(branches.values()))
    report.append(row("total", total_lines, total_branches))
    for name, (total, hit) in (("lines", total_lines), ("branches", total_branches)):
        state = "met" if percent(hit, total) >= TARGET else "below the target"
        report.append(f"{name}: {percent(hit, total):.1f}% against {TARGET:.0f}%, {state}")

    report.append("")
    report.append("Cover points")
    if not covers:
        report.append("  none found in the coverage files")
    for (path, name), count in sorted(covers.items()):
        report.append(f"  {path}: {name:40s} {count:8d}" + ("" if count else "  not hit"))
    missing = []
    for path, name in REQUIRED_COVERS:
        if (path, name) not in covers:
            missing.append(f"{path}: {name} not collected")
        elif covers[(path, name)] == 0:
            missing.append(f"{path}: {name} not hit")
    for line in missing:
        report.append(f"required cover point {line}")

    text = "\n".join(report) + "\n"
    with open(os.path.join(args.folder, "report.txt"), "w") as handle:
        handle.write(text)
    print(text, end="")
    if missing:
        sys.exit(1)


if __name__ == "__main__":
    main()
