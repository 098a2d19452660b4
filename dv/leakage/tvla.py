#!/usr/bin/env python3
# Fixed-vs-random Welch t-test on toggle-count traces

import argparse
import sys
import warnings
from pathlib import Path

import numpy as np
from scipy import stats

THRESHOLD = 4.5
POINTS_SHOWN = 12


def fail(message):
    print(f"tvla: {message}")
    sys.exit(1)


def read_info(path):
    if not path.is_file():
        fail(f"{path} is missing")
    info = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 2:
            fail(f"{path}: cannot parse '{line}'")
        info[fields[0]] = fields[1]
    for name in ("mode", "traces", "samples", "fixed", "shares", "bits", "skipped", "seconds"):
        if name not in info:
            fail(f"{path} has no {name} line")
    return info


def load(directory, mode, expected_traces, allow_skipped):
    info = read_info(directory / f"info_{mode}.txt")
    traces = int(info["traces"])
    samples = int(info["samples"])
    if int(info["skipped"]) != 0 and not allow_skipped:
        fail(f"{mode} run left {info['skipped']} variables out of the count")
    if traces != expected_traces:
        fail(f"{mode} run has {traces} traces, {expected_traces} required")

    # check the sizes before reading, so that a short file fails
    trace_path = directory / f"traces_{mode}.u16"
    set_path = directory / f"sets_{mode}.u8"
    for path, size in ((trace_path, traces * samples * 2), (set_path, traces)):
        if not path.is_file():
            fail(f"{path} is missing")
        if path.stat().st_size != size:
            fail(f"{path} holds {path.stat().st_size} bytes, {size} expected")
    data = np.fromfile(trace_path, dtype="<u2").reshape(traces, samples).astype(np.float64)
    sets = np.fromfile(set_path, dtype=np.uint8)
    if not np.isin(sets, (0, 1)).all():
        fail(f"{set_path} holds a set other than 0 or 1")
    fixed = sets == 1
    if fixed.sum() != int(info["fixed"]) or fixed.sum() < 2 or (~fixed).sum() < 2:
        fail(f"{set_path} does not match the run's fixed count")
    return info, data, fixed


def welch(fixed_values, random_values):
    # SciPy warns about samples that never vary, which are handled below
    with warnings.catch_warnings():
        warnings.simplefilter("ignore", RuntimeWarning)
        t_values, _ = stats.ttest_ind(fixed_values, random_values, axis=0, equal_var=False)
    t_values = np.asarray(t_values, dtype=np.float64)

    # A point that never varies gives 0/0. It leaks only if the sets differ.
    flat = ~np.isfinite(t_values)
    if flat.any():
        differ = fixed_values.mean(axis=0) != random_values.mean(axis=0)
        t_values[flat] = np.where(differ[flat], np.inf, 0.0)
    return t_values


def show_points(label, t_values, names):
    order = np.argsort(-np.abs(t_values))
    over = int((np.abs(t_values) >= THRESHOLD).sum())
    print(f"tvla: {label}: max |t| {np.abs(t_values).max():.2f} at {names(order[0])}, "
          f"{over} points at or above {THRESHOLD}")
    for index in order[:min(over, POINTS_SHOWN)]:
        print(f"tvla:   {names(index)}, t {t_values[index]:.2f}")
    return over


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--build", required=True)
    parser.add_argument("--mode", choices=("masked", "zero"), required=True)
    parser.add_argument("--traces", required=True, type=int)
    parser.add_argument("--pair-distance", type=int, default=0)
    parser.add_argument("--allow-skipped", action="store_true")
    parser.add_argument("--expect", choices=("pass", "leak"), required=True)
    args = parser.parse_args()

    info, data, fixed = load(args.dir, args.mode, args.traces, args.allow_skipped)
    samples = data.shape[1]
    if samples < 2:
        fail(f"{args.mode} run has {samples} samples per trace, no cycle before the result")
    print(f"tvla: {args.build} {args.mode}: {data.shape[0]} traces ({fixed.sum()} fixed) of "
          f"{samples} cycles over {info['bits']} bits, traced in {info['seconds']} s")

    # Sample k is the edge k cycles after the one that took the job, and the
    # driver ends every trace on the edge that presents the session key. That
    # key is the unit's specified output and leaves it recombined, so it
    # always tells a fixed key from a random one. The verdict covers the
    # cycles before it, and the result cycle is reported beside it.
    result = samples - 1
    label = f"{args.build} {args.mode}"

    def cycle_name(index):
        return f"cycle {index} ({result - index} before the result)"

    # first order
    first = welch(data[fixed], data[~fixed])
    print(f"tvla: {label} first order, test window cycles 0 to {result - 1}")
    over = show_points(f"{label} first order", first[:result], cycle_name)
    first_window = np.abs(first[:result]).max()
    first_result = abs(first[result])
    print(f"tvla: {label} first order at the result cycle {result}, outside the window: "
          f"|t| {first_result:.2f}")
    summary = [f"first {first_window:.2f} first-result-cycle {first_result:.2f}"]

    # second order: centred products of pairs up to the distance apart
    if args.pair_distance > 0:
        centred = {}
        for name, rows in (("fixed", fixed), ("random", ~fixed)):
            block = data[rows]
            centred[name] = block - block.mean(axis=0)
        second = []
        pairs = []
        for offset in range(args.pair_distance + 1):
            count = samples - offset
            products = [centred[name][:, :count] * centred[name][:, offset:offset + count]
                        for name in ("fixed", "random")]
            second.append(welch(products[0], products[1]))
            pairs.extend((start, start + offset) for start in range(count))
        second = np.concatenate(second)
        in_window = np.array([result not in pair for pair in pairs])
        window_pairs = [pair for pair, inside in zip(pairs, in_window) if inside]
        print(f"tvla: {label} second order over {len(window_pairs)} pairs at most "
              f"{args.pair_distance} cycles apart inside the window")
        over += show_points(f"{label} second order", second[in_window],
                            lambda index: f"cycles {window_pairs[index][0]} and "
                            f"{window_pairs[index][1]}")
        second_window = np.abs(second[in_window]).max()
        second_result = np.abs(second[~in_window]).max()
        print(f"tvla: {label} second order over the pairs with the result cycle, outside "
              f"the window: max |t| {second_result:.2f}")
        summary.append(f"second {second_window:.2f} second-result-cycle {second_result:.2f}")

    report = args.dir / f"tvla_{args.mode}.txt"
    report.write_text(" ".join(summary) + f" seconds {info['seconds']}\n")
    if args.expect == "pass" and over > 0:
        print(f"tvla: {label}: FAILED, leakage at or above {THRESHOLD} inside the window")
        sys.exit(1)
    if args.expect == "leak" and over == 0:
        print(f"tvla: {label}: FAILED, the control stays below {THRESHOLD} inside the window")
        sys.exit(1)
    verdict = "passed" if args.expect == "pass" else "passed, the control leaks as it must"
    print(f"tvla: {label}: {verdict}")


if __name__ == "__main__":
    main()
