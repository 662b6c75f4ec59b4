#!/usr/bin/env python3
"""Welch's t between the fixed and the random traces of a leakage campaign."""

import argparse
import sys

import numpy as np


class TraceError(Exception):
    pass


def read_traces(paths):
    header = None
    ops = None
    jobs = {}
    for path in paths:
        with open(path) as text:
            lines = text.read().splitlines()
        if not lines or not lines[0].startswith("welch "):
            raise TraceError(f"{path}: no campaign header")
        if header is None:
            header = lines[0]
        elif lines[0] != header:
            raise TraceError(f"{path}: header '{lines[0]}' differs from '{header}'")
        file_ops = []
        count = None
        for number, line in enumerate(lines[1:], start=2):
            fields = line.split()
            if fields[0] == "ops":
                count = int(fields[1])
            elif fields[0] == "op":
                file_ops.append(" ".join(fields[2:]))
            elif fields[0] == "job":
                index = int(fields[1])
                if fields[2] not in ("fixed", "random"):
                    raise TraceError(f"{path}:{number}: class '{fields[2]}'")
                if index in jobs:
                    raise TraceError(f"{path}:{number}: job {index} appears twice")
                jobs[index] = (fields[2] == "fixed", [int(value) for value in fields[3:]])
            else:
                raise TraceError(f"{path}:{number}: unparsed line")
        if count is None or count != len(file_ops):
            raise TraceError(f"{path}: operation list of {len(file_ops)} entries against a count of {count}")
        if ops is None:
            ops = file_ops
        elif file_ops != ops:
            raise TraceError(f"{path}: operation list differs from the first file's")
    if header is None or not jobs:
        raise TraceError("no traces")
    fields = header.split()
    expected = int(fields[fields.index("jobs") + 1])
    return expected, ops, jobs


def welch_t(fixed, random):
    mean_f, mean_r = fixed.mean(axis=0), random.mean(axis=0)
    var_f, var_r = fixed.var(axis=0, ddof=1), random.var(axis=0, ddof=1)
    spread = np.sqrt(var_f / len(fixed) + var_r / len(random))
    diff = mean_f - mean_r
    t = np.zeros_like(diff, dtype=float)
    spread_zero = spread == 0
    # equal constants carry no difference, unequal ones an unbounded one
    t[~spread_zero] = diff[~spread_zero] / spread[~spread_zero]
    t[spread_zero & (diff != 0)] = np.inf
    return t


def analyse(expected, ops, jobs, threshold, top):
    errors = []
    if len(jobs) != expected:
        errors.append(f"{len(jobs)} traces, {expected} expected")
    missing = sorted(set(range(expected)) - set(jobs))
    if missing:
        errors.append(f"jobs missing from the traces, first {missing[:5]}")
    lengths = {len(samples) for _, samples in jobs.values()}
    if lengths != {len(ops)}:
        errors.append(f"trace lengths {sorted(lengths)} against {len(ops)} operations")
        return errors, None
    matrix = np.array([samples for _, samples in jobs.values()], dtype=float)
    is_fixed = np.array([fixed for fixed, _ in jobs.values()])
    if (matrix < 0).any():
        errors.append(f"{int((matrix < 0).sum())} negative samples")
    if (matrix.sum(axis=1) <= 0).any():
        errors.append(f"{int((matrix.sum(axis=1) <= 0).sum())} traces without a register change")
    fixed, random = matrix[is_fixed], matrix[~is_fixed]
    if len(fixed) < 2 or len(random) < 2 or abs(len(fixed) - len(random)) > 1:
        errors.append(f"{len(fixed)} fixed and {len(random)} random traces")
        return errors, None

    t = welch_t(fixed, random)
    magnitude = np.abs(t)
    worst = int(np.argmax(magnitude))
    print(f"traces {len(matrix)} ({len(fixed)} fixed, {len(random)} random), samples {len(ops)}")
    # loads move the stores, not the probed registers
    print(f"operations that change no probed register in any trace: {int((matrix == 0).all(axis=0).sum())}")
    print(f"max |t| {magnitude[worst]:.2f} at operation {worst} ({ops[worst]})")
    above = int((magnitude >= threshold).sum())
    print(f"operations at or above |t| = {threshold}: {above} of {len(ops)}")
    for index in np.argsort(-magnitude)[:top]:
        print(f"  operation {index:5d} {ops[index]:<28} |t| {magnitude[index]:9.2f}  "
              f"mean fixed {fixed[:, index].mean():10.1f} random {random[:, index].mean():10.1f}")
    ladder = [i for i, op in enumerate(ops) if op.split()[1] == "LADDER"]
    if ladder:
        inside = max(ladder, key=lambda i: magnitude[i])
        print(f"max |t| over the {len(ladder)} LADDER operations {magnitude[inside]:.2f} at operation {inside}")
    return errors, magnitude[worst]


def self_test(threshold):
    """Planted traces: no difference must stay below the threshold, a small one must cross it."""
    rng = np.random.default_rng(5)
    base = rng.normal(1000.0, 30.0, size=(2000, 64))
    is_fixed = np.arange(2000) % 2 == 0
    quiet = np.abs(welch_t(base[is_fixed], base[~is_fixed])).max()
    planted = base.copy()
    planted[is_fixed, 17] += 9.0
    loud = np.abs(welch_t(planted[is_fixed], planted[~is_fixed]))
    constant = np.ones((10, 3))
    constant[::2, 1] = 2.0
    flags = np.arange(10) % 2 == 0
    split = welch_t(constant[flags], constant[~flags])
    problems = []
    if quiet >= threshold:
        problems.append(f"equal classes give |t| {quiet:.2f}")
    if int(np.argmax(loud)) != 17 or loud[17] < threshold:
        problems.append(f"a planted difference gives |t| {loud[17]:.2f} at its index")
    if split[0] != 0 or not np.isinf(split[1]):
        problems.append("constant samples are not handled")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("traces", nargs="+")
    parser.add_argument("--threshold", type=float, default=4.5)
    parser.add_argument("--top", type=int, default=10)
    parser.add_argument("--expect", choices=("below", "above", "any"), default="below",
                        help="what the maximum |t| must be against the threshold")
    args = parser.parse_args()

    problems = self_test(args.threshold)
    for problem in problems:
        print(f"ERROR analysis self-test: {problem}")
    try:
        expected, ops, jobs = read_traces(args.traces)
    except (OSError, ValueError, IndexError, TraceError) as error:
        print(f"ERROR {error}")
        return 1
    errors, worst = analyse(expected, ops, jobs, args.threshold, args.top)
    for error in errors:
        print(f"ERROR {error}")
    if problems or errors:
        return 1
    if args.expect == "below" and worst >= args.threshold:
        print(f"FAIL max |t| {worst:.2f} is not below {args.threshold}")
        return 1
    if args.expect == "above" and worst < args.threshold:
        print(f"FAIL max |t| {worst:.2f} does not reach {args.threshold}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
