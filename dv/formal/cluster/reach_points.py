#!/usr/bin/env python3
"""First depth of each reach point of a task's model, and a bounded search of its other assertions."""

import argparse
import json
import re
import subprocess
import sys
import time
from pathlib import Path

from model_trace import aiger_header, aiger_number

FRAME = re.compile(r"^\s*(\d+) \+ :")
ASSERTED = re.compile(r"^Output (\d+) of miter .* was asserted in frame (\d+)")
NONE_ASSERTED = re.compile(r"^No output asserted in (\d+) frames")


def run_bmc(abc, aig, zeroed, start, depth, timeout, log_path):
    # ABC's bmc3 -a crashed with a segmentation fault whenever it found a
    # third failing output, so each run looks for one point with plain bmc3
    # and the points found so far are tied to zero. No other point fails
    # before the frame where the last one was found, so the search goes on
    # from that frame.
    zero = "".join(f"zeropo -N {index}; " for index in sorted(zeroed))
    script = f"read_aiger {aig}; strash; {zero}bmc3 -S {start} -F {depth} -v"
    start = time.monotonic()
    with open(log_path, "w") as log:
        try:
            proc = subprocess.run([abc, "-c", script], stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout, check=False)
            status = proc.returncode
        except subprocess.TimeoutExpired:
            status = "timeout"
    elapsed = time.monotonic() - start

    last_frame = -1
    found = None
    finished = False
    for line in Path(log_path).read_text().splitlines():
        match = FRAME.match(line)
        if match:
            last_frame = int(match.group(1))
        match = ASSERTED.match(line)
        if match:
            found = (int(match.group(1)), int(match.group(2)))
        if NONE_ASSERTED.match(line):
            finished = True
    return status, elapsed, last_frame, found, finished


def tie_initial_values(aig, ywa, out):
    # The harness registers without reset or initial value get free start
    # values from sby, one input each that only frame 0 reads. Tying those
    # inputs to zero starts them at zero, as the cluster's own registers are.
    tied = {entry["input"] for entry in ywa["inits"]}
    data = aig.read_bytes()
    counts, body_start = aiger_header(data, aig)
    inputs, latches, outputs, ands = counts[1:5]
    lines = data[body_start:].split(b"\n")
    sections = latches + outputs + sum(counts[5:9])
    body, rest = lines[:sections], b"\n".join(lines[sections:])

    def constant(literal):
        variable = literal >> 1
        if 1 <= variable <= inputs and variable - 1 in tied:
            return literal & 1
        return literal

    fixed = []
    for text in body:
        fields = text.split()
        fields[0] = str(constant(int(fields[0]))).encode()
        fixed.append(b" ".join(fields))

    def encode(value):
        encoded = bytearray()
        while value & ~0x7F:
            encoded.append((value & 0x7F) | 0x80)
            value >>= 7
        encoded.append(value)
        return encoded

    gates = bytearray()
    position = 0
    left = 2 * (inputs + latches + 1)
    for _ in range(ands):
        delta, position = aiger_number(rest, position)
        right0 = left - delta
        delta, position = aiger_number(rest, position)
        right1 = right0 - delta
        right0, right1 = sorted((constant(right0), constant(right1)), reverse=True)
        gates += encode(left - right0) + encode(right0 - right1)
        left += 2
    out.write_bytes(data[:body_start] + b"\n".join(fixed) + b"\n" + bytes(gates) +
                    rest[position:])


def reduce_model(abc, task_dir, log_path):
    # ABC's constant correspondence on the folded AIG drops the data-path
    # flops that hold zero from the reset state on. model_trace.py checks the
    # result against the simulator.
    model = task_dir / "model"
    ywa = json.loads((model / "design_aiger.ywa").read_text())
    tied = model / "design_tied.aig"
    reduced = model / "design_reduced.aig"
    tie_initial_values(model / "design_aiger.aig", ywa, tied)
    script = f"read_aiger {tied}; fold; strash; &get -n; &scorr -k; &put; print_stats; write_aiger {reduced}"
    with open(log_path, "w") as log:
        status = subprocess.run([abc, "-c", script], stdout=log, stderr=subprocess.STDOUT,
                                check=False).returncode
    if status != 0 or not reduced.is_file():
        return None
    return reduced


def task_depth(config):
    # sby leaves the task's own options in the copy of the file it ran
    if not config.is_file():
        return None
    for line in config.read_text().splitlines():
        match = re.match(r"^depth\s+(\d+)\s*$", line.strip())
        if match:
            return int(match.group(1))
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("task_dir", type=Path, help="folder of the reach task that sby made")
    parser.add_argument("--depth", type=int, help="frames per run (default: the task's depth)")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per run")
    parser.add_argument("--loop", type=int, default=12, help="cycles in one ring loop")
    parser.add_argument("--abc", default="yosys-abc")
    parser.add_argument("--trace", type=Path,
                        help="output of lnc_cluster_trace_tb; the task's AIG and the reduced one "
                             "must reach its points in the same frames before any search")
    args = parser.parse_args()

    if args.depth is None:
        args.depth = task_depth(args.task_dir / "config.sby")
        if args.depth is None:
            print(f"no depth in {args.task_dir / 'config.sby'}", file=sys.stderr)
            return 2

    model = args.task_dir / "model"
    aig = model / "design_aiger.aig"
    ywa = model / "design_aiger.ywa"
    if not aig.is_file() or not ywa.is_file():
        print(f"missing {aig} or {ywa}", file=sys.stderr)
        return 2
    names = [".".join(part.strip("\\") for part in path)
             for path in json.loads(ywa.read_text())["asserts"]]
    reduced = reduce_model(args.abc, args.task_dir, args.task_dir / "reach_reduce.log")
    if reduced is None:
        print(f"the model reduction failed ({args.task_dir / 'reach_reduce.log'})", file=sys.stderr)
        return 2
    aig = reduced
    if args.trace is not None:
        for model_aig in (model / "design_aiger.aig", reduced):
            check = subprocess.run([sys.executable, str(Path(__file__).with_name("model_trace.py")),
                                    str(args.task_dir), str(args.trace), "--aig", str(model_aig)],
                                   check=False)
            if check.returncode != 0:
                print(f"{model_aig} departs from the simulator's read", file=sys.stderr)
                return 2
    reach = {index for index, name in enumerate(names) if name.split(".")[-1].startswith("reach_")}

    zeroed = set()
    results = []
    outcome = 1
    run = 0
    searched = -1
    start = 0
    while True:
        log_path = args.task_dir / f"reach_points_{run}.log"
        status, elapsed, last_frame, found, finished = run_bmc(
            args.abc, aig.resolve(), zeroed, start, args.depth, args.timeout, log_path)
        minutes = elapsed / 60
        if found is not None:
            index, frame = found
            if index not in reach:
                print(f"{names[index]} failed in frame {frame}: not a reach point ({log_path})")
                searched = frame - 1
                break
            print(f"{names[index]}: reached in frame {frame} ({frame / args.loop:.1f} loops), "
                  f"run {run} took {minutes:.0f} min")
            results.append((names[index], frame))
            zeroed.add(index)
            start = frame
            run += 1
            if zeroed >= reach:
                outcome = 0
                break
            continue
        if finished and status == 0:
            print(f"no further point reached in {args.depth} frames, run {run} took {minutes:.0f} min")
            searched = args.depth - 1
            # A model without reach points passes on a finished search alone
            outcome = 0 if results or not reach else 1
        else:
            print(f"run {run} stopped ({status}) after frame {last_frame} and {minutes:.0f} min")
            searched = last_frame
        break

    for index in sorted(reach - zeroed):
        print(f"{names[index]}: not reached up to frame {searched}")
    return outcome


if __name__ == "__main__":
    sys.exit(main())
