#!/usr/bin/env python3
"""Correct-acquisition rate of the sync unit against a double-precision NumPy model."""
import argparse
import concurrent.futures
import os
import subprocess
import sys
import time

import numpy as np

PROMPT_SCALE = 16 * 4 * np.sqrt(40920.0)
PERIOD_S = 1e-3
TOLERANCE = 0.02

FULL_POINTS = [
    (cn0, k, length, 100 if length == 1800 else 1000)
    for cn0 in (15, 20, 25)
    for k in range(1, 7)
    for length in (20, 25, 100, 1800)
]

# Reduced set for the short CI run
SHORT_POINTS = [
    (15, 2, 20, 300),
    (20, 1, 25, 300),
    (20, 3, 100, 150),
    (25, 1, 1800, 4),
]


def make_trials(cn0, k, length, trials):
    """Codes, true delays, polarities and prompts of one point, from a fixed seed."""
    rng = np.random.default_rng([cn0, k, length, trials])
    amplitude = np.sqrt(2.0 * 10.0 ** (cn0 / 10.0) * PERIOD_S)
    epochs = np.arange(k * length)
    out = []
    for _ in range(trials):
        code = rng.integers(0, 2, length)
        sign = 1.0 - 2.0 * code
        delta = int(rng.integers(length))
        polarity = int(rng.integers(2))
        data = -1.0 if polarity else 1.0
        x = amplitude * data * sign[(epochs + delta) % length] + rng.standard_normal(k * length)
        prompts = np.clip(np.round(PROMPT_SCALE * x), -(2**31), 2**31 - 1).astype(np.int64)
        out.append((code, delta, polarity, x, prompts))
    return out


def model_decision(code, k, x):
    """Fold, correlate at every delay and pick the largest |R|, lowest delay on a tie."""
    length = code.size
    sign = 1.0 - 2.0 * code
    folded = x.reshape(k, length).sum(axis=0)
    index = (np.arange(length)[None, :] + np.arange(length)[:, None]) % length
    correlation = sign[index] @ folded
    delay = int(np.argmax(np.abs(correlation)))
    return delay, int(correlation[delay] < 0)


def write_stimulus(path, k, trials):
    with open(path, "w") as stimulus:
        for number, (code, _, _, _, prompts) in enumerate(trials):
            value = 0
            for bit in np.nonzero(code)[0]:
                value |= 1 << int(bit)
            stimulus.write(f"{number} {code.size} {k} {value:x}\n")
            stimulus.write(" ".join(str(int(p)) for p in prompts))
            stimulus.write("\n")


def run_point(point, simulator, work, coverage):
    cn0, k, length, count = point
    name = f"cn{cn0}_k{k}_n{length}"
    trials = make_trials(cn0, k, length, count)
    stimulus = os.path.join(work, name + ".in")
    results = os.path.join(work, name + ".out")
    log = os.path.join(work, name + ".log")
    write_stimulus(stimulus, k, trials)
    command = [simulator, "+test=rate", f"+in={stimulus}", f"+out={results}", "+gap=3",
               "+verilator+rand+reset+2", f"+verilator+seed+{cn0 * 100 + k}"]
    if coverage:
        command.append(f"+verilator+coverage+file+{os.path.join(work, name + '.dat')}")
    with open(log, "w") as log_file:
        status = subprocess.run(command, stdout=log_file, stderr=subprocess.STDOUT,
                                timeout=7200).returncode
    with open(log) as log_file:
        text = log_file.read()
    errors = []
    if status != 0 or "\n1 passed, 0 failed" not in text:
        errors.append(f"simulation failed or a bit-exact check failed (see {log})")

    rtl = {}
    if os.path.exists(results):
        with open(results) as result_file:
            for line in result_file:
                fields = line.split()
                if len(fields) != 5:
                    errors.append(f"unparsed result line: {line.strip()}")
                    continue
                rtl[int(fields[0])] = (int(fields[1]), int(fields[2]))
    if len(rtl) != count:
        errors.append(f"{len(rtl)} results for {count} trials")

    model_correct = 0
    rtl_correct = 0
    for number, (code, delta, polarity, x, _) in enumerate(trials):
        if model_decision(code, k, x) == (delta, polarity):
            model_correct += 1
        if rtl.get(number) == (delta, polarity):
            rtl_correct += 1
    os.remove(stimulus)
    return point, model_correct / count, rtl_correct / count, errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--simulator", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--points", choices=("full", "short"), default="full")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--coverage", action="store_true",
                        help="the simulator is a coverage build; keep its data in the work folder")
    args = parser.parse_args()

    os.makedirs(args.work, exist_ok=True)
    points = FULL_POINTS if args.points == "full" else SHORT_POINTS
    start = time.time()
    passed = failed = 0
    print(f"{'C/N0':>5} {'K':>2} {'Ns':>5} {'trials':>6} {'model':>7} {'RTL':>7} {'diff':>7}")
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_point, point, args.simulator, args.work, args.coverage) for point in points]
        for job in jobs:
            (cn0, k, length, count), model_rate, rtl_rate, errors = job.result()
            difference = rtl_rate - model_rate
            ok = not errors and abs(difference) <= TOLERANCE
            print(f"{cn0:>5} {k:>2} {length:>5} {count:>6} {model_rate:7.4f} {rtl_rate:7.4f} "
                  f"{difference:+7.4f} {'ok' if ok else 'FAIL'}")
            for error in errors:
                print(f"      {error}")
            passed += ok
            failed += not ok
    print(f"sync rate: {len(points)} points in {time.time() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
