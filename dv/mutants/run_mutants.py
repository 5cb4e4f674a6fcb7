#!/usr/bin/env python3
"""Apply each row of mutants.tsv, or of another table in its format, to a copy of the tree and run its test."""
import argparse
import concurrent.futures
import csv
import os
import shlex
import shutil
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from run_tests import FAIL_LINE, ROOT, read_tests, verdict  # noqa: E402

MUTANTS = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")


def rows(path):
    with open(path) as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))


def listed(file_name):
    """Rows of a TSV keyed by mutant id: the rest of the line, or '' when there is none."""
    path = os.path.join(ROOT, "dv", "mutants", file_name)
    found = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, _, rest = line.rstrip("\n").partition("\t")
                    found[ident] = rest
    return found


def test_named(name):
    for test in read_tests(None):
        if test["name"] == name:
            return test
    raise SystemExit(f"test {name} is in no tests.list")


def first_error(log):
    found = FAIL_LINE.search(open(log, errors="replace").read())
    if not found:
        return ""
    line = found.string[found.start():].split("\n", 1)[0].strip()
    return line[:160]


def one(row, args):
    folder = os.path.join(args.build, row["id"])
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for part in ("rtl", "dv", "syn", "sw"):
        if os.path.isdir(os.path.join(ROOT, part)):
            shutil.copytree(os.path.join(ROOT, part), os.path.join(folder, part))
    if row["kind"] == "patch":
        # A change over several lines is a unified diff beside the table, named by the row
        diff = os.path.join(os.path.dirname(os.path.abspath(args.table)), row["id"].lower() + ".patch")
        if not os.path.exists(diff):
            return row, "patch missing"
        with open(diff) as handle:
            applied = subprocess.run(["patch", "-p1", "--forward", "--batch", "--silent"], cwd=folder,
                                     stdin=handle, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
        if applied.returncode != 0:
            return row, "patch does not apply"
    else:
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

    test = test_named(row["test"])
    log = os.path.join(folder, "run.log")
    build = shlex.split(args.sim_build) + ["-F", test["filelist"], "--top", test["top"]]
    if subprocess.run(build, cwd=folder, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                      stdin=subprocess.DEVNULL).returncode != 0:
        return row, "does not build"
    command = shlex.split(args.sim_cmd) + ["-F", test["filelist"], "--top", test["top"],
                                           "--seed", test["seed"]] + test["args"]
    # The first error line decides the verdict, so the run stops there rather
    # than waiting for a hung cluster to reach the testbench's watchdog
    start = time.time()
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=folder, stdout=out, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        while process.poll() is None:
            time.sleep(5)
            stop = FAIL_LINE.search(open(log, errors="replace").read()) is not None
            if stop or time.time() - start > args.timeout:
                try:
                    os.killpg(process.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
                process.wait()
                if not stop:
                    return row, "wall-clock time-out (no kill)"
        code = process.returncode
    if verdict(code, log) is None:
        return row, "survived"
    seen = first_error(log)
    # A design assertion can stop the run after the test's own checks passed
    if "TEST PASSED" in open(log, errors="replace").read():
        seen = (seen + "; " if seen else "") + "the test's own checks passed"
    return row, "killed" + (f" ({seen})" if seen else "")


def timed(row, args):
    start = time.time()
    row, outcome = one(row, args)
    return row, outcome, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=MUTANTS,
                        help="rows to apply; kind 'none' marks a row with no change, its reason last, and kind "
                             "'patch' a row whose change is the diff <id in lower case>.patch beside the table")
    parser.add_argument("--only", nargs="*", help="run these row ids only")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--sim-cmd", default=os.environ.get("SIM_RUN", ""))
    parser.add_argument("--sim-build", default=os.environ.get("SIM_BUILD", ""))
    args = parser.parse_args()
    if not args.sim_cmd or not args.sim_build:
        sys.exit("no simulator command: set SIM_RUN and SIM_BUILD")
    table = rows(args.table)
    if not table:
        sys.exit(f"{args.table} has no rows")
    # Waivers and proofs name rows of the mutant table only
    own_table = os.path.abspath(args.table) == MUTANTS
    waived = listed("waivers.tsv") if own_table else {}
    equivalent = listed("equivalent.tsv") if own_table else {}
    label = "mutant" if own_table else "row"
    for row in table:
        if row["kind"] == "none":
            print(f"{label} {row['id']:>3} no one-line change: {row.get('reason') or 'no reason given'}")
    table = [row for row in table if row["kind"] != "none" and (not args.only or row["id"] in args.only)]
    if len(waived) > 2:
        sys.exit("at most two mutants may be waived")
    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)

    killed = bad = 0
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row, outcome, seconds in pool.map(lambda row: timed(row, args), table):
            note = f" [{seconds:.0f} s]"
            if outcome.startswith("killed"):
                killed += 1
            elif outcome == "survived" and row["id"] in waived:
                note += f" (waived: {waived[row['id']]})"
            elif outcome == "survived" and row["id"] in equivalent:
                note += " (listed as proved equivalent: make mutants-prove)"
            else:
                bad += 1
            print(f"{label} {row['id']:>3} {row['unit']:12s} {row['file']}:{row['line']:<5} {outcome}{note}", flush=True)
    print(f"{killed} killed, {bad} not killed or not run, {len(table) - killed - bad} waived or proved equivalent"
          f" ({time.time() - start:.0f} s)")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
