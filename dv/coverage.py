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
COVER = re.compile(r"(?:\b(\w+)\s*:\s*)?\bcover\s+property\b")
PRODUCT = os.path.join("rtl", "cluster.f")

# What the figures leave out, and why. The report prints this table.
EXCLUSIONS = [
    ("lines between `ifndef SYNTHESIS and its `endif",
     "assertions, cover points and their helpers, which are not built into the chip"),
    ("files outside rtl/", "testbenches, models and proof harnesses, which are not part of the design"),
    ("cover points under `ifdef FORMAL", "built only by the cluster proofs (make formal-full), not by any simulation"),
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


def read_filelist(path):
    """Source files of a .f list, with its -F and -f lists read in turn"""
    files = []
    folder = os.path.dirname(path)
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if not line or line.startswith("+"):
                continue
            if line.startswith(("-F ", "-f ")):
                files += read_filelist(os.path.normpath(os.path.join(folder, line[3:].strip())))
            elif not line.startswith("-"):
                files.append(os.path.normpath(os.path.join(folder, line)))
    return files


def simulation_defines():
    """Macros a simulation build can see: Verilator's own, those of the
    file lists and those the sources define"""
    defined = {"VERILATOR"}
    for path in glob.glob(os.path.join(ROOT, "dv", "**", "*.f"), recursive=True):
        defined.update(re.findall(r"\+define\+(\w+)", open(path, errors="replace").read()))
    for top in ("dv", "rtl"):
        for path in glob.glob(os.path.join(ROOT, top, "**", "*.sv*"), recursive=True):
            defined.update(re.findall(r"^\s*`define\s+(\w+)", open(path, errors="replace").read(), re.MULTILINE))
    return defined


def built_text(text, defined):
    """The text with the lines of `ifdef branches that no simulation builds
    blanked, such as the proof-only parts under `ifdef FORMAL"""
    kept = []
    stack = []
    for line in text.split("\n"):
        word = line.strip().split()
        directive = word[0] if word else ""
        name = word[1] if len(word) > 1 else ""
        if directive in ("`ifdef", "`ifndef"):
            taken = (name in defined) == (directive == "`ifdef")
            stack.append([taken, taken])
        elif directive == "`elsif" and stack:
            stack[-1][1] = not stack[-1][0] and name in defined
            stack[-1][0] = stack[-1][0] or stack[-1][1]
        elif directive == "`else" and stack:
            stack[-1][1] = not stack[-1][0]
        elif directive == "`endif" and stack:
            stack.pop()
        active = all(branch for _, branch in stack)
        kept.append(line if active and not directive.startswith("`") else "")
    return "\n".join(kept)


def source_covers():
    """Cover points that the simulation builds hold: (file, label) pairs,
    the places of any that have no label, and the proof-only ones"""
    found = set()
    unnamed = []
    proof_only = set()
    defined = simulation_defines()
    for top in ("dv", "rtl"):
        for path in sorted(glob.glob(os.path.join(ROOT, top, "**", "*.sv*"), recursive=True)):
            text = open(path, errors="replace").read()
            name = os.path.relpath(path, ROOT)
            everything = {match.group(1) for match in COVER.finditer(re.sub(r"//[^\n]*", "", text))}
            text = built_text(text, defined)
            text = re.sub(r"//[^\n]*", "", text)
            text = re.sub(r"/\*.*?\*/", lambda match: "\n" * match.group(0).count("\n"), text, flags=re.DOTALL)
            for match in COVER.finditer(text):
                if match.group(1):
                    found.add((name, match.group(1)))
                else:
                    unnamed.append(f"{name}:{text.count(chr(10), 0, match.start()) + 1}")
            proof_only.update((name, label) for label in everything - {label for _, label in found} if label)
    return found, unnamed, proof_only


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
    # Each test that ran leaves a .run file before it starts
    runs = sorted(glob.glob(os.path.join(args.folder, "*.run")))
    missing = [os.path.basename(path)[:-4] for path in runs if not os.path.exists(path[:-4] + ".dat")]
    # verilator_coverage passes over a line it cannot read, so every file is read here first
    empty = [os.path.basename(path) for path in inputs if not read_points(path)]
    merged = os.path.join(args.folder, "merged.dat")
    if os.path.exists(merged):
        os.unlink(merged)
    result = subprocess.run(["verilator_coverage", "--write", merged] + inputs)
    if result.returncode != 0 or not os.path.exists(merged):
        sys.exit(f"verilator_coverage could not merge the files of {args.folder} (exit {result.returncode})")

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
    report.append("Left out of the figures:")
    for what, reason in EXCLUSIONS:
        report.append(f"  {what}: {reason}")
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

    problems = []
    for name, (total, hit) in (("lines", total_lines), ("branches", total_branches)):
        if percent(hit, total) < TARGET:
            problems.append(f"{name} at {percent(hit, total):.1f}%, under {TARGET:.0f}%")

    # Every RTL file of the product with a process outside its checking lines
    # must be in the data. Verilator counts no line of a continuous assignment
    # or an instance, so a file of those alone has no points.
    for path in read_filelist(PRODUCT):
        if path not in excluded:
            excluded[path] = checking_lines(path)
        with open(os.path.join(ROOT, path), errors="replace") as handle:
            numbered = enumerate(handle, 1)
            has_process = any(re.match(r"\s*always", line.split("//")[0]) and number not in excluded[path]
                              for number, line in numbered)
        if has_process and not any(key[0] == path for key in lines):
            problems.append(f"{path}: no line of it in the coverage data")

    # Every cover point written in the sources must be in the data, and hit
    written, unnamed, proof_only = source_covers()
    for place in unnamed:
        problems.append(f"{place}: cover property without a label, which the report cannot name")
    report.append("")
    report.append("Cover points")
    for key in sorted(written | set(covers)):
        path, name = key
        if key not in covers:
            report.append(f"  {path}: {name:40s}        -  not in the coverage data")
            problems.append(f"cover point {name} ({path}) not in the coverage data")
            continue
        count = covers[key]
        report.append(f"  {path}: {name:40s} {count:8d}" + ("" if count else "  not hit"))
        if not count:
            problems.append(f"cover point {name} ({path}) not hit")
    hit_points = sum(1 for count in covers.values() if count)
    report.append(f"cover points: {hit_points} of {len(written | set(covers))} hit")
    if proof_only:
        report.append("Proof-only cover points, which no simulation builds and make formal-full reaches:")
        for path, name in sorted(proof_only):
            report.append(f"  {path}: {name}")

    for name in empty:
        problems.append(f"{name} holds no coverage point")
    for name in missing:
        problems.append(f"test {name.replace('__', '/')} ran but left no coverage file")
    report.append("")
    for problem in problems:
        report.append(f"FAILED: {problem}")
    report.append("coverage: " + ("failed" if problems else "passed"))

    text = "\n".join(report) + "\n"
    with open(os.path.join(args.folder, "report.txt"), "w") as handle:
        handle.write(text)
    print(text, end="")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
