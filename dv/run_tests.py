#!/usr/bin/env python3
"""Run every tests.list under dv/ in the simulator or in Verilator."""
import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
FAIL_LINE = re.compile(r"^\s*(\[\d+\] )?(%Error|%Fatal|ERROR|FATAL)", re.MULTILINE)


def read_tests(units):
    tests = []
    for listing in sorted(glob.glob(os.path.join(ROOT, "dv", "**", "tests.list"), recursive=True)):
        unit = os.path.relpath(os.path.dirname(listing), os.path.join(ROOT, "dv"))
        if units and unit not in units:
            continue
        with open(listing) as handle:
            for number, line in enumerate(handle, 1):
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                words = shlex.split(line)
                if len(words) < 3:
                    sys.exit(f"{listing}:{number}: expected 'name top seed [plusargs]'")
                tests.append({"unit": unit, "name": f"{unit}/{words[0]}", "top": words[1],
                              "seed": words[2], "args": words[3:],
                              "filelist": os.path.join("dv", unit, "tb.f")})
    return tests


def read_known(backend):
    """Lines are 'name reason', or 'name [sim] reason' for a failure in one backend only."""
    known = {}
    path = os.path.join(ROOT, "dv", "known_failures.list")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    reason = reason.strip()
                    only = re.match(r"\[(sim|verilator)\]\s*", reason)
                    if only:
                        if only.group(1) != backend:
                            continue
                        reason = reason[only.end():]
                    known[name] = reason
    return known


def run(command, log, timeout):
    """Run in a session of its own, so that a time-out ends the compilers or
    simulators it started as well"""
    start = time.time()
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = "timeout"
    return code, time.time() - start


def verdict(code, log):
    text = open(log, errors="replace").read()
    if code != 0:
        return f"exit {code}"
    if FAIL_LINE.search(text):
        return "error line in log"
    if "TEST PASSED" not in text:
        return "no TEST PASSED line"
    return None


def verilator_build(unit, top, build, timeout, build_jobs=1):
    folder = os.path.join(build, "vl", f"{unit.replace('/', '_')}_{top}")
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "build.log")
    # The C++ is built with Verilator's default optimization (OPT_FAST), never
    # for the host's own instruction set
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
               "-F", os.path.join("dv", unit, "tb.f"), "--top-module", top,
               "-Mdir", folder, "-o", "simv", "-j", "1", "--build-jobs", str(build_jobs)]
    code, _ = run(command, log, timeout)
    return (os.path.join(folder, "simv") if code == 0 else None), log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--backend", choices=["sim", "verilator"], default="sim")
    parser.add_argument("--sim-cmd", default=os.environ.get("SIM_RUN", ""))
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--build-timeout", type=int, default=2400,
                        help="seconds for one Verilator build")
    parser.add_argument("--known-timeout", type=int, default=60,
                        help="seconds for a test listed as a known failure")
    parser.add_argument("--units", nargs="*")
    parser.add_argument("--skip-units", nargs="*", default=[])
    parser.add_argument("--only", nargs="*", help="test names unit/name")
    parser.add_argument("--skip-tops", nargs="*", default=[],
                        help="leave out the tests of these benches, given as unit/top")
    args = parser.parse_args()

    tests = [test for test in read_tests(args.units) if test["unit"] not in args.skip_units]
    if args.only:
        tests = [test for test in tests if test["name"] in args.only]
    tests = [test for test in tests if f"{test['unit']}/{test['top']}" not in args.skip_tops]
    if not tests:
        sys.exit("no tests found")
    known = read_known(args.backend)
    logs = os.path.join(args.build, args.backend)
    os.makedirs(logs, exist_ok=True)

    # +simulator_only: the test is skipped in Verilator, for runs too long for it
    skipped = [test for test in tests if args.backend == "verilator" and "+simulator_only" in test["args"]]
    tests = [test for test in tests if test not in skipped]
    for test in skipped:
        print(f"{args.backend:9s} {test['name']:48s}   SKIPPED (+simulator_only: too long for this backend)")

    binaries = {}
    if args.backend == "verilator":
        pairs = sorted({(test["unit"], test["top"]) for test in tests})
        build_jobs = max(1, args.jobs // max(1, len(pairs)))
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            built = pool.map(lambda pair: (pair, verilator_build(*pair, args.build, args.build_timeout, build_jobs)),
                             pairs)
            for pair, (binary, log) in built:
                binaries[pair] = (binary, log)
    elif not args.sim_cmd:
        sys.exit("no simulator command: set SIM_RUN or pass --sim-cmd")

    def one(test):
        log = os.path.join(logs, test["name"].replace("/", "__") + ".log")
        if args.backend == "sim":
            command = shlex.split(args.sim_cmd) + ["-F", test["filelist"], "--top", test["top"],
                                                   "--seed", test["seed"]] + test["args"]
        else:
            binary, build_log = binaries[(test["unit"], test["top"])]
            if binary is None:
                return test, f"build failed ({os.path.relpath(build_log, ROOT)})", 0.0, log
            # Every register starts from a random value of the test's seed
            command = [binary, f"+verilator+seed+{test['seed']}", "+verilator+rand+reset+2"] + test["args"]
        limit = args.known_timeout if test["name"] in known else args.timeout
        code, seconds = run(command, log, limit)
        return test, verdict(code, log), seconds, log

    passed = failed = known_failed = 0
    fixed = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for test, problem, seconds, log in pool.map(one, tests):
            name = test["name"]
            if problem is None:
                passed += 1
                state = "PASS"
                if name in known:
                    fixed.append(name)
            elif name in known:
                known_failed += 1
                state = f"KNOWN FAIL ({problem}; {known[name]})"
            else:
                failed += 1
                state = f"FAIL ({problem}; log {os.path.relpath(log, ROOT)})"
            print(f"{args.backend:9s} {name:48s} {seconds:6.1f}s  {state}", flush=True)

    if known_failed:
        print(f"{known_failed} listed known issue(s) failed as listed in dv/known_failures.list")
    for name in fixed:
        print(f"{name} passes but is listed as a known failure: take it off the list")
    print(f"{passed} passed, {failed + len(fixed)} failed" + (f", {len(skipped)} skipped" if skipped else ""))
    sys.exit(1 if failed or fixed else 0)


if __name__ == "__main__":
    main()
