#!/usr/bin/env python3
"""Run every tests.list under dv/ in the simulator or in Verilator."""
import argparse
import glob
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
FAIL_LINE = re.compile(r"^\s*(\[\d+\] )?(%Error|%Fatal|ERROR|FATAL).*$", re.MULTILINE)
TIMES = os.path.join("dv", "test_times.list")
OUTSIDE_CI = os.path.join("dv", "outside_ci.list")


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


def read_named(path):
    """Lines of 'name rest', without comments and blank lines"""
    named = {}
    if os.path.exists(os.path.join(ROOT, path)):
        with open(os.path.join(ROOT, path)) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, rest = line.partition(" ")
                    named[name] = rest.strip()
    return named


def read_for_backend(path, backend):
    """Lines are 'name reason', or 'name [sim] reason' for one backend only."""
    found = {}
    for name, reason in read_named(path).items():
        only = re.match(r"\[(sim|verilator)\]\s*", reason)
        if only:
            if only.group(1) != backend:
                continue
            reason = reason[only.end():]
        found[name] = reason
    return found


KNOWN = os.path.join("dv", "known_failures.list")
# Verilator ends a run at its first error with a line of its own, which
# repeats no message
STOP_LINE = re.compile(r"Verilog \$stop\s*$")


def read_known_entries():
    """Entries of dv/known_failures.list: a line 'name [backend] reason',
    then indented lines, each the text of an error line that the failure
    prints, with * for any text"""
    entries = []
    path = os.path.join(ROOT, KNOWN)
    if not os.path.exists(path):
        return entries
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            if line[0].isspace():
                if not entries:
                    sys.exit(f"{KNOWN}:{number}: an error line with no test above it")
                pattern = ".*".join(re.escape(piece) for piece in text.split("*"))
                entries[-1]["expect"].append((text, re.compile(pattern)))
                continue
            name, _, reason = text.partition(" ")
            entries.append({"name": name, "reason": reason.strip(), "expect": [], "line": number})
    for entry in entries:
        if not entry["expect"]:
            sys.exit(f"{KNOWN}:{entry['line']}: {entry['name']} names no error line")
    return entries


def read_known(backend):
    """Known failures of one backend: name to (reason, expected error lines)"""
    known = {}
    for entry in read_known_entries():
        reason = entry["reason"]
        only = re.match(r"\[(sim|verilator)\]\s*", reason)
        if only:
            if only.group(1) != backend:
                continue
            reason = reason[only.end():]
        known[entry["name"]] = (reason, entry["expect"])
    return known


def unlisted_error(code, log, expect):
    """Why a failed run of a known failure is not the listed one, or None.
    The run must have ended by itself and printed error lines, the first
    expected line must be among them, and each must match an expected line."""
    if code == "timeout":
        return "time-out"
    errors = [match.group(0) for match in FAIL_LINE.finditer(open(log, errors="replace").read())]
    errors = [line for line in errors if not STOP_LINE.search(line)]
    if not errors:
        return "no error line"
    for line in errors:
        if not any(pattern.search(line) for _, pattern in expect):
            return f"unlisted error: {line.strip()}"
    if not any(expect[0][1].search(line) for line in errors):
        return f"no error line '{expect[0][0]}'"
    return None


def read_times():
    times = {}
    for name, seconds in read_named(TIMES).items():
        try:
            times[name] = float(seconds)
        except ValueError:
            sys.exit(f"{TIMES}: no time for {name}")
    return times


RUNNING = set()


def stop_all(signum, frame):
    """Each test runs in a session of its own, so end them before leaving"""
    for pid in list(RUNNING):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + signum)


def run(command, log, timeout, extra_env=None):
    """Run in a session of its own, so that a time-out ends the compilers or
    simulators it started as well. Returns the exit code (or "timeout"), the
    wall-clock seconds and the CPU seconds of the process and its children."""
    start = time.time()
    with open(log, "w") as out:
        env = dict(os.environ, **extra_env) if extra_env else None
        process = subprocess.Popen(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True, env=env)
        expired = threading.Event()

        def stop():
            expired.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        RUNNING.add(process.pid)
        timer = threading.Timer(timeout, stop)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        RUNNING.discard(process.pid)
        process.returncode = os.waitstatus_to_exitcode(status)
    code = "timeout" if expired.is_set() else process.returncode
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


def verdict(code, log):
    text = open(log, errors="replace").read()
    if code != 0:
        return f"exit {code}"
    if FAIL_LINE.search(text):
        return "error line in log"
    if "TEST PASSED" not in text:
        return "no TEST PASSED line"
    return None


def bench_folder(build, unit, top):
    return os.path.join(build, f"{unit.replace('/', '_')}_{top}")


def job_pool(folder, jobs):
    """A make jobserver that every Verilator build joins, so that the C++
    compiles of all benches together keep to --jobs. Returns the MAKEFLAGS
    that name it and the descriptor that keeps it open."""
    path = os.path.join(os.path.abspath(folder), "jobserver")
    if os.path.exists(path):
        os.unlink(path)
    os.mkfifo(path)
    # Opened for both reading and writing, so that no make sees it closed
    handle = os.open(path, os.O_RDWR)
    os.write(handle, b"+" * (jobs - 1))
    return f"-j{jobs} --jobserver-auth=fifo:{path}", handle


def verilator_build(unit, top, args):
    folder = bench_folder(os.path.join(args.build, "vl_coverage" if args.coverage else "vl"), unit, top)
    # A build that was stopped can leave a precompiled header cut short, which
    # make then takes as up to date. Only a finished build leaves its stamp, so
    # a folder without one is built again from empty.
    stamp = os.path.join(folder, "build.done")
    if os.path.isdir(folder) and not os.path.exists(stamp):
        shutil.rmtree(folder)
    os.makedirs(folder, exist_ok=True)
    if os.path.exists(stamp):
        os.unlink(stamp)
    log = os.path.join(folder, "build.log")
    # An optimized build compiles each generated file on its own, because
    # joined, the cluster bench is tens of megabytes of C++ that one compiler
    # works through alone. An unoptimized build joins them into one file,
    # which saves about a fifth of a unit bench's compile. Never built for the
    # host's own instruction set.
    groups = "1" if args.cxx_opt == "-O0" else "0"
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
               "-F", os.path.join("dv", unit, "tb.f"), "--top-module", top,
               "-Mdir", folder, "-o", "simv", "--verilate-jobs", "1", "--output-groups", groups,
               "--output-split", "20000", "--output-split-cfuncs", "2000"]
    # The compiler cache shares the objects of the Verilator runtime between benches
    make_flags = f"OPT_FAST={args.cxx_opt} OPT_SLOW=-O0 OPT_GLOBAL=-O2"
    if shutil.which("ccache"):
        make_flags += " OBJCACHE=ccache"
    command += ["-MAKEFLAGS", make_flags]
    if args.coverage:
        command += ["--coverage-line", "--coverage-user"]
    code, seconds, cpu = run(command, log, args.build_timeout, {"MAKEFLAGS": args.make_jobs})
    if code == 0:
        open(stamp, "w").close()
    print(f"verilator build {unit}/{top}: {seconds:.0f}s, {cpu:.0f} CPU seconds"
          + ("" if code == 0 else f", FAILED ({os.path.relpath(log, ROOT)})"), flush=True)
    return (os.path.join(folder, "simv") if code == 0 else None), log


class Scheduler:
    """Hands out tests long-first. In the simulator the first run of a bench
    fills its compile cache, so the other tests of that bench wait for it
    rather than compile the bench again each."""

    def __init__(self, tests, expected, warm):
        self.lock = threading.Condition()
        self.waiting = {}
        self.first = {}
        if warm:
            for test in sorted(tests, key=lambda test: expected(test)):
                self.first.setdefault((test["unit"], test["top"]), test["name"])
            for key in self.first:
                self.waiting[key] = True
        total = {}
        for test in tests:
            key = (test["unit"], test["top"])
            total[key] = total.get(key, 0.0) + expected(test)

        def order(test):
            key = (test["unit"], test["top"])
            if self.first.get(key) == test["name"]:
                return (0, -total[key])
            return (1, -expected(test))

        self.pending = sorted(tests, key=order)

    def take(self):
        with self.lock:
            while self.pending:
                for index, test in enumerate(self.pending):
                    key = (test["unit"], test["top"])
                    if not self.waiting.get(key) or self.first.get(key) == test["name"]:
                        return self.pending.pop(index)
                self.lock.wait()
            return None

    def done(self, test):
        with self.lock:
            key = (test["unit"], test["top"])
            if self.first.get(key) == test["name"]:
                self.waiting[key] = False
                self.lock.notify_all()


def closing(folder, steps):
    """The closing line of make ci. Every test of a test step counts once, and
    every other check counts as one. A step is a test step when its name is
    given as tests:NAME. A step that left no exit status, or a test step that
    left no counts, failed."""
    passed = failed = 0
    for step in steps:
        tests, _, name = step.rpartition(":")
        try:
            with open(os.path.join(folder, name + ".status")) as handle:
                status = int(handle.read().strip())
        except (OSError, ValueError):
            print(f"{name}: no exit status, so it did not run to its end")
            failed += 1
            continue
        if not tests:
            print(f"{name}: " + ("passed" if status == 0 else f"FAILED (exit {status})"))
            passed += status == 0
            failed += status != 0
            continue
        try:
            with open(os.path.join(folder, name + ".summary")) as handle:
                step_passed, step_failed, step_skipped = (int(word) for word in handle.read().split())
        except (OSError, ValueError):
            print(f"{name}: no test counts (exit {status})")
            failed += 1
            continue
        print(f"{name}: {step_passed} passed, {step_failed} failed, {step_skipped} skipped")
        passed += step_passed
        failed += step_failed
        if status != 0 and step_failed == 0:
            print(f"{name}: exit {status} without a failed test")
            failed += 1
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


def write_summary(path, passed, failed, skipped):
    if path:
        with open(path, "w") as handle:
            handle.write(f"{passed} {failed} {skipped}\n")


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "--closing":
        closing(sys.argv[2], sys.argv[3:])
    parser = argparse.ArgumentParser()
    parser.add_argument("--backend", choices=["sim", "verilator"], default="sim")
    parser.add_argument("--sim-cmd", default=os.environ.get("SIM_RUN", ""))
    parser.add_argument("--sim-cache-option", default=os.environ.get("SIM_CACHE_OPTION", ""),
                        help="simulator option that names a folder for its compiled bench")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--build-timeout", type=int, default=2400,
                        help="seconds for one Verilator build")
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="C++ compile jobs shared by the Verilator builds (default: --jobs)")
    parser.add_argument("--cxx-opt", default="-O0", choices=["-O0", "-O1", "-O2", "-Os"],
                        help="C++ optimization of the Verilator builds")
    parser.add_argument("--coverage", action="store_true",
                        help="Verilator: count line, branch and cover points, one data file a test")
    parser.add_argument("--coverage-dir",
                        help="folder for the coverage files (default: coverage under --build)")
    parser.add_argument("--summary", metavar="FILE",
                        help="write the counts of passed, failed and skipped tests to FILE")
    parser.add_argument("--zero-state", action="store_true",
                        help="Verilator: start every register from zero instead of a random value")
    parser.add_argument("--known-timeout", type=int, default=60,
                        help="seconds for a test listed as a known failure")
    parser.add_argument("--units", nargs="*")
    parser.add_argument("--skip-units", nargs="*", default=[])
    parser.add_argument("--only", nargs="*", help="test names unit/name")
    parser.add_argument("--skip-tops", nargs="*", default=[],
                        help="leave out the tests of these benches, given as unit/top")
    parser.add_argument("--ci", action="store_true",
                        help=f"leave out the tests of {OUTSIDE_CI}")
    parser.add_argument("--outside-ci", action="store_true",
                        help=f"run only the tests of {OUTSIDE_CI}")
    parser.add_argument("--skip-known", action="store_true",
                        help="leave out the tests listed as known failures")
    parser.add_argument("--known-only", action="store_true",
                        help="run only the tests listed as known failures")
    parser.add_argument("--record-times", metavar="FILE",
                        help="write the CPU seconds of every test run, for the long-first order")
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, stop_all)
    signal.signal(signal.SIGINT, stop_all)

    tests = [test for test in read_tests(args.units) if test["unit"] not in args.skip_units]
    if args.only:
        unknown = set(args.only) - {test["name"] for test in tests}
        if unknown:
            sys.exit(f"no such test: {' '.join(sorted(unknown))}")
        tests = [test for test in tests if test["name"] in args.only]
    tests = [test for test in tests if f"{test['unit']}/{test['top']}" not in args.skip_tops]
    known = read_known(args.backend)
    # dv/outside_ci.list names a test (unit/name) or a whole bench (unit/top)
    outside = read_for_backend(OUTSIDE_CI, args.backend)
    everything = read_tests(None)
    names = {test["name"] for test in everything} | {f"{test['unit']}/{test['top']}" for test in everything}
    for name in [entry["name"] for entry in read_known_entries()] + list(read_named(OUTSIDE_CI)):
        if name not in names:
            sys.exit(f"{name} is listed but is in no tests.list")
    for test in tests:
        bench = f"{test['unit']}/{test['top']}"
        if test["name"] not in outside and bench in outside:
            outside[test["name"]] = outside[bench]
    # Tests left out by a selection are not reported; tests left out for a
    # reason are, each with its reason
    selected = []
    if args.outside_ci:
        selected += [test for test in tests if test["name"] not in outside]
    if args.known_only:
        selected += [test for test in tests if test["name"] not in known]
    dropped = {test["name"] for test in selected}
    tests = [test for test in tests if test["name"] not in dropped]
    left_out = []
    if args.ci:
        left_out += [(test, f"outside CI: {outside[test['name']]}") for test in tests if test["name"] in outside]
    if args.skip_known:
        left_out += [(test, "known failure, run by make test-known") for test in tests
                     if test["name"] in known and test["name"] not in outside]
    # +simulator_only: the test is skipped in Verilator, for runs too long for it
    if args.backend == "verilator":
        left_out += [(test, "+simulator_only: too long for this backend") for test in tests
                     if "+simulator_only" in test["args"]]
    first_reason = {}
    for test, reason in left_out:
        first_reason.setdefault(test["name"], (test, reason))
    left_out = list(first_reason.values())
    tests = [test for test in tests if test["name"] not in first_reason]
    if not tests and not left_out:
        sys.exit("no tests found")
    for test, reason in left_out:
        print(f"{args.backend:9s} {test['name']:48s}   SKIPPED ({reason})")
    if not tests:
        write_summary(args.summary, 0, 0, len(left_out))
        print(f"0 passed, 0 failed, {len(left_out)} skipped")
        return
    logs = os.path.join(args.build, args.backend)
    os.makedirs(logs, exist_ok=True)
    coverage_dir = os.path.abspath(args.coverage_dir or os.path.join(args.build, "coverage"))
    if args.coverage:
        os.makedirs(coverage_dir, exist_ok=True)

    times = read_times()

    def expected(test):
        # A test without a recorded time is taken as long, so it starts early
        return times.get(test["name"], 1000.0)

    binaries = {}
    if args.backend == "verilator":
        pairs = sorted({(test["unit"], test["top"]) for test in tests})
        args.make_jobs, pool = job_pool(logs, args.build_jobs if args.build_jobs > 0 else args.jobs)
        builder = Scheduler([{"unit": unit, "top": top, "name": f"{unit}/{top}"} for unit, top in pairs],
                            lambda pair: 0.0, False)

        def build_worker():
            while True:
                pair = builder.take()
                if pair is None:
                    return
                binaries[(pair["unit"], pair["top"])] = verilator_build(pair["unit"], pair["top"], args)

        workers = [threading.Thread(target=build_worker) for _ in range(min(args.jobs, len(pairs)))]
        for worker in workers:
            worker.start()
        for worker in workers:
            worker.join()
        os.close(pool)
    elif not args.sim_cmd:
        sys.exit("no simulator command: set SIM_RUN or pass --sim-cmd")

    def one(test):
        log = os.path.join(logs, test["name"].replace("/", "__") + ".log")
        if args.backend == "sim":
            command = shlex.split(args.sim_cmd) + ["-F", test["filelist"], "--top", test["top"],
                                                   "--seed", test["seed"]] + test["args"]
            if args.sim_cache_option:
                cache = bench_folder(os.path.join(args.build, "cache"), test["unit"], test["top"])
                os.makedirs(cache, exist_ok=True)
                command += [args.sim_cache_option, cache]
        else:
            binary, build_log = binaries[(test["unit"], test["top"])]
            if binary is None:
                return f"build failed ({os.path.relpath(build_log, ROOT)})", "build failed", 0.0, 0.0, log
            # Every register starts from a random value of the test's seed
            start = "+verilator+rand+reset+0" if args.zero_state else "+verilator+rand+reset+2"
            command = [binary, f"+verilator+seed+{test['seed']}", start] + test["args"]
            if args.coverage:
                # The .run file tells the coverage report that this test's data must exist
                data = os.path.join(coverage_dir, test["name"].replace("/", "__") + ".dat")
                for stale in (data, data[:-4] + ".run"):
                    if os.path.exists(stale):
                        os.unlink(stale)
                with open(data[:-4] + ".run", "w") as handle:
                    handle.write(test["name"] + "\n")
                command.append(f"+verilator+coverage+file+{data}")
        limit = args.known_timeout if test["name"] in known else args.timeout
        code, seconds, cpu = run(command, log, limit)
        problem = verdict(code, log)
        if problem is None and args.backend == "verilator" and args.coverage and not os.path.exists(data):
            problem = "no coverage file written"
        unlisted = None
        if problem is not None and test["name"] in known:
            unlisted = unlisted_error(code, log, known[test["name"]][1])
        return problem, unlisted, seconds, cpu, log

    scheduler = Scheduler(tests, expected, args.backend == "sim" and bool(args.sim_cache_option))
    results = {}
    counts = {"passed": 0, "failed": 0, "known": 0}
    fixed = []
    printing = threading.Lock()

    def worker():
        while True:
            test = scheduler.take()
            if test is None:
                return
            try:
                problem, unlisted, seconds, cpu, log = one(test)
            finally:
                scheduler.done(test)
            name = test["name"]
            with printing:
                results[name] = cpu
                if problem is None:
                    counts["passed"] += 1
                    state = "PASS"
                    if name in known:
                        fixed.append(name)
                elif name in known and unlisted is None:
                    counts["known"] += 1
                    state = f"KNOWN FAIL ({problem}; {known[name][0]})"
                else:
                    counts["failed"] += 1
                    if name in known:
                        problem = f"{problem}, not the listed failure: {unlisted}"
                    state = f"FAIL ({problem}; log {os.path.relpath(log, ROOT)})"
                print(f"{args.backend:9s} {name:48s} {seconds:6.1f}s {cpu:6.1f} CPU s  {state}", flush=True)

    workers = [threading.Thread(target=worker) for _ in range(max(1, min(args.jobs, len(tests))))]
    for thread in workers:
        thread.start()
    for thread in workers:
        thread.join()

    if args.record_times:
        merged = dict(times)
        merged.update(results)
        with open(args.record_times, "w") as handle:
            handle.write("# CPU seconds of each test in the simulator, written by dv/run_tests.py --record-times;\n"
                         "# used only to start long tests first\n")
            for name in sorted(merged):
                handle.write(f"{name} {merged[name]:.1f}\n")

    if counts["known"]:
        print(f"{counts['known']} listed known issue(s) failed as listed in dv/known_failures.list")
    for name in fixed:
        print(f"{name} passes but is listed as a known failure: take it off the list")
    skipped = len(left_out)
    failed = counts["failed"] + len(fixed)
    write_summary(args.summary, counts["passed"], failed, skipped)
    print(f"{counts['passed']} passed, {failed} failed" + (f", {skipped} skipped" if skipped else ""))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
