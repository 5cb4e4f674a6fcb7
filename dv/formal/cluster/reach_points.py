#!/usr/bin/env python3
"""First depth of each reach point, from the model of a finished reach task."""

import argparse
import json
import re
import subprocess
import sys
import time
from pathlib import Path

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
    script = f"read_aiger {aig}; fold; strash; {zero}bmc3 -S {start} -F {depth} -v"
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("task_dir", type=Path, help="folder of the reach task that sby made")
    parser.add_argument("--depth", type=int, default=170, help="frames per run")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per run")
    parser.add_argument("--loop", type=int, default=12, help="cycles in one ring loop")
    parser.add_argument("--abc", default="yosys-abc")
    args = parser.parse_args()

    model = args.task_dir / "model"
    aig = model / "design_aiger.aig"
    ywa = model / "design_aiger.ywa"
    if not aig.is_file() or not ywa.is_file():
        print(f"missing {aig} or {ywa}", file=sys.stderr)
        return 2
    names = [".".join(part.strip("\\") for part in path)
             for path in json.loads(ywa.read_text())["asserts"]]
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
            outcome = 0 if results else 1
        else:
            print(f"run {run} stopped ({status}) after frame {last_frame} and {minutes:.0f} min")
            searched = last_frame
        break

    for index in sorted(reach - zeroed):
        print(f"{names[index]}: not reached up to frame {searched}")
    return outcome


if __name__ == "__main__":
    sys.exit(main())
