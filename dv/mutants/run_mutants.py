#!/usr/bin/env python3
"""Apply each row of mutants.tsv to a copy of the tree and run its test."""
import argparse
import concurrent.futures
import csv
import os
import re
import shlex
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
FAIL_LINE = re.compile(r"^\s*(\[\d+\] )?(%Error|%Fatal|ERROR|FATAL)", re.MULTILINE)


def rows():
    with open(os.path.join(ROOT, "dv", "mutants", "mutants.tsv")) as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))


def waivers():
    path = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
    found = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, _, reason = line.rstrip("\n").partition("\t")
                    found[ident] = reason
    return found


def proved():
    path = os.path.join(ROOT, "dv", "mutants", "equivalent.tsv")
    found = set()
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    found.add(line.split("\t", 1)[0])
    return found


def test_line(name):
    unit, test = name.split("/", 1)
    with open(os.path.join(ROOT, "dv", unit, "tests.list")) as handle:
        for line in handle:
            words = shlex.split(line.split("#", 1)[0])
            if words and words[0] == test:
                return unit, words
    raise SystemExit(f"test {name} is not in dv/{unit}/tests.list")


def one(row, args):
    folder = os.path.join(args.build, row["id"])
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for part in ("rtl", "dv", "syn", "sw"):
        if os.path.isdir(os.path.join(ROOT, part)):
            shutil.copytree(os.path.join(ROOT, part), os.path.join(folder, part))
    target = os.path.join(folder, row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")
    # A line that moved is found again by its text, if that text is unique
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        places = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
        if len(places) != 1:
            return row, "line gone"
        number = places[0]
    lines[number - 1] = row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))

    unit, words = test_line(row["test"])
    filelist = os.path.join("dv", unit, "tb.f")
    log = os.path.join(folder, "run.log")
    build = shlex.split(args.sim_build) + ["-F", filelist, "--top", words[1]]
    if subprocess.run(build, cwd=folder, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                      stdin=subprocess.DEVNULL).returncode != 0:
        return row, "does not build"
    command = shlex.split(args.sim_cmd) + ["-F", filelist, "--top", words[1], "--seed", words[2]] + words[3:]
    try:
        with open(log, "w") as out:
            code = subprocess.run(command, cwd=folder, stdout=out, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=args.timeout).returncode
    except subprocess.TimeoutExpired:
        return row, "wall-clock time-out (no kill)"
    text = open(log, errors="replace").read()
    if code != 0 or FAIL_LINE.search(text) or "TEST PASSED" not in text:
        return row, "killed"
    return row, "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--sim-cmd", default=os.environ.get("SIM_RUN", ""))
    parser.add_argument("--sim-build", default=os.environ.get("SIM_BUILD", ""))
    args = parser.parse_args()
    if not args.sim_cmd or not args.sim_build:
        sys.exit("no simulator command: set SIM_RUN and SIM_BUILD")
    table = rows()
    if not table:
        sys.exit("the mutant table has no rows")
    waived = waivers()
    equivalent = proved()
    if len(waived) > 2:
        sys.exit("at most two mutants may be waived")
    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)

    killed = bad = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row, outcome in pool.map(lambda row: one(row, args), table):
            note = ""
            if outcome == "killed":
                killed += 1
            elif outcome == "survived" and row["id"] in waived:
                note = f" (waived: {waived[row['id']]})"
            elif outcome == "survived" and row["id"] in equivalent:
                note = " (listed as proved equivalent: make mutants-prove)"
            else:
                bad += 1
            print(f"mutant {row['id']:>3} {row['unit']:12s} {row['file']}:{row['line']:<5} {outcome}{note}", flush=True)
    print(f"{killed} killed, {bad} not killed or not run, {len(table) - killed - bad} waived or proved equivalent")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
