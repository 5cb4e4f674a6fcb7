#!/usr/bin/env python3
"""Runs one read through a task's proof model and compares its reach points with the simulator's."""

import argparse
import json
import re
import sys
from pathlib import Path

# Inputs of the read in lnc_cluster_trace_tb: node 0 reads line 0 and every
# channel is ready. Unlisted inputs, and the start values of registers that
# have none, are zero. The reset covers frame 0.
INPUTS = {
    "issue_i": 1,
    "rsp_ready_i": 0b111,
    "rcl_ready_i": 0b111,
    "mem_accept_i": 1,
    "mem_answer_i": 1,
    "dma_ready_i": 1,
}

POINTS = ["reach_ready", "reach_request", "reach_answer", "reach_conflict", "reach_ack", "reach_fill"]

TRACE = re.compile(r"^trace (\S+) (\d+)$")

# The reach points are clocked assertions, which the model checks on the
# values sampled at the clock edge, so each fails one frame after the frame
# in which the simulator sees its condition
SAMPLED = 1


def aiger_header(data, name):
    # The counts M I L O A B C J F of a binary AIGER file, absent ones zero,
    # and where the lines after the header begin
    end = data.index(b"\n")
    header = data[:end].decode().split()
    if header[0] != "aig":
        raise ValueError(f"{name}: not a binary AIGER file")
    counts = [int(field) for field in header[1:]] + [0] * 8
    return counts[:9], end + 1


def aiger_number(data, position):
    # One delta of the AND section, seven bits a byte, low bits first
    value = 0
    shift = 0
    while True:
        byte = data[position]
        position += 1
        value |= (byte & 0x7F) << shift
        if not byte & 0x80:
            return value, position
        shift += 7


def read_aiger(path):
    data = path.read_bytes()
    counts, position = aiger_header(data, path)
    maximum, inputs, latches, outputs, ands, bad, constraints, justice, fairness = counts

    def line():
        nonlocal position
        end = data.index(b"\n", position)
        text = data[position:end].decode()
        position = end + 1
        return text

    latch_list = []
    for _ in range(latches):
        fields = [int(field) for field in line().split()]
        latch_list.append((fields[0], fields[1] if len(fields) > 1 else 0))
    output_list = [int(line()) for _ in range(outputs)]
    bad_list = [int(line()) for _ in range(bad)]
    if not bad_list:
        # ABC writes the properties of a folded model as plain outputs
        bad_list = output_list
    constraint_list = [int(line()) for _ in range(constraints)]
    for _ in range(justice):
        for _ in range(int(line())):
            line()
    for _ in range(fairness):
        line()

    and_list = []
    left = 2 * (inputs + latches + 1)
    for _ in range(ands):
        delta0, position = aiger_number(data, position)
        delta1, position = aiger_number(data, position)
        right0 = left - delta0
        and_list.append((left, right0, right0 - delta1))
        left += 2
    return maximum, inputs, latch_list, bad_list, constraint_list, and_list


def simulate(task_dir, aig, frames):
    model = task_dir / "model"
    maximum, inputs, latches, bad, constraints, ands = read_aiger(aig)
    ywa = json.loads((model / "design_aiger.ywa").read_text())
    names = [".".join(part.strip("\\") for part in path).split(".")[-1] for path in ywa["asserts"]]
    port_bits = {}
    for entry in ywa["inputs"]:
        port = ".".join(part.strip("\\") for part in entry["path"])
        port_bits[entry["input"]] = (port, entry["offset"])

    value = bytearray(2 * (maximum + 1))
    value[1] = 1
    state = [init if init in (0, 1) else 0 for _, init in latches]
    first = {}
    for frame in range(frames):
        for index in range(inputs):
            port, offset = port_bits.get(index, (None, 0))
            bit = 0
            if port == "rst_ni":
                bit = 1 if frame > 0 else 0
            elif port in INPUTS:
                bit = (INPUTS[port] >> offset) & 1
            value[2 * index + 2] = bit
            value[2 * index + 3] = bit ^ 1
        for index, bit in enumerate(state):
            literal = 2 * (inputs + 1 + index)
            value[literal] = bit
            value[literal + 1] = bit ^ 1
        for left, right0, right1 in ands:
            bit = value[right0] & value[right1]
            value[left] = bit
            value[left + 1] = bit ^ 1
        broken = [index for index, literal in enumerate(constraints) if not value[literal]]
        if broken:
            raise RuntimeError(f"frame {frame}: the inputs break assumption {broken[0]} of the model")
        for index, literal in enumerate(bad):
            if value[literal] and names[index] in POINTS and names[index] not in first:
                first[names[index]] = frame
        state = [value[next_state] for next_state, _ in latches]
    return first


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("task_dir", type=Path, help="folder of a reach task that sby made")
    parser.add_argument("sim_log", type=Path, help="output of lnc_cluster_trace_tb")
    parser.add_argument("--aig", type=Path, help="AIG to run (default: the task's own)")
    args = parser.parse_args()
    aig = args.aig or args.task_dir / "model" / "design_aiger.aig"

    expected = {}
    end = None
    for text in args.sim_log.read_text().splitlines():
        match = TRACE.match(text.strip())
        if match:
            if match.group(1) == "end":
                end = int(match.group(2))
            else:
                expected[match.group(1)] = int(match.group(2))
    if end is None:
        print(f"{args.sim_log}: the simulation did not finish", file=sys.stderr)
        return 2
    missing = [point for point in POINTS if point not in expected]
    if missing:
        print(f"{args.sim_log}: points not reached in the simulator: {', '.join(missing)}", file=sys.stderr)
        return 2

    print(f"running {aig}")
    found = simulate(args.task_dir, aig, max(expected.values()) + SAMPLED + 2)
    status = 0
    for point in POINTS:
        model = found.get(point)
        same = model == expected[point] + SAMPLED
        if not same:
            status = 1
        print(f"{point}: simulator frame {expected[point]}, model frame {model}, "
              f"{'as expected' if same else 'DIFFERENT'}")
    return status


if __name__ == "__main__":
    sys.exit(main())
