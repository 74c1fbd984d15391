#!/usr/bin/env python3
"""PLL phase-error variance from the closed-loop run of the loops unit."""
import sys

import numpy as np

SETTLE_UPDATES = 250
MIN_SEGMENTS = 20
MIN_SEGMENT_UPDATES = 1000
TOLERANCE = 0.15
BANDWIDTH_HZ = 10.0
# (C/N0 dB-Hz, Doppler rate Hz/s, DLL bandwidth Hz, code held aligned) by the testbench's
# point index
POINTS = [
    (25.0, 0.0, 2.0, 0.0),
    (30.0, 0.0, 2.0, 0.0),
    (25.0, -1.0, 2.0, 0.0),
    (30.0, -1.0, 2.0, 0.0),
    (25.0, 0.0, 0.0, 1.0),
    (30.0, 0.0, 0.0, 1.0),
    (25.0, -1.0, 0.0, 1.0),
    (30.0, -1.0, 0.0, 1.0),
]
IMPULSE_TAPS = 60

# Two-sided 95% quantiles of Student's t, by degrees of freedom
T_QUANTILES = {19: 2.093, 29: 2.045, 39: 2.023, 49: 2.010, 59: 2.001, 79: 1.990, 99: 1.984}


def t_quantile(dof):
    known = [d for d in sorted(T_QUANTILES) if d <= dof]
    if not known:
        raise SystemExit(f"{dof + 1} segments are too few for an interval")
    return T_QUANTILES[known[-1]]


def wrap(cycles):
    return cycles - np.round(cycles)


def read_log(path):
    setup = {}
    points = {}
    rows = {}
    errors = None
    with open(path) as log:
        for number, line in enumerate(log, 1):
            words = line.split()
            if not words:
                continue
            if words[0] == "setup":
                for key, value in zip(words[1::2], words[2::2]):
                    setup[key] = float(value)
            elif words[0] == "point" and len(words) == 10:
                fields = dict(zip(words[2::2], words[3::2]))
                points[int(words[1])] = tuple(
                    float(fields[key]) for key in ("cn0", "rate", "dll_bw_hz", "code_held")
                )
                rows[int(words[1])] = []
            elif words[0] == "u" and len(words) == 11:
                rows[int(words[1])].append([float(word) for word in words[2:]])
            elif words[0] == "end" and len(words) == 3:
                errors = int(words[2])
            else:
                raise SystemExit(f"{path}:{number}: unparsed line: {line.strip()}")
    if errors is None:
        raise SystemExit(f"{path}: the run did not finish")
    if errors != 0:
        raise SystemExit(f"{path}: the testbench counted {errors} errors")
    for key in ("tcoh_s", "pll_bw_hz", "segments", "segment_updates"):
        if key not in setup:
            raise SystemExit(f"{path}: setup value {key} is missing")
    return setup, points, {point: np.array(data) for point, data in rows.items()}


# Least-squares impulse response from discriminator noise to phase error
def impulse_bandwidth(error, noise, period):
    count = len(error)
    columns = [np.concatenate([np.zeros(lag), noise[: count - lag]]) for lag in range(IMPULSE_TAPS)]
    design = np.stack(columns, axis=1)[IMPULSE_TAPS:]
    response, *_ = np.linalg.lstsq(design, error[IMPULSE_TAPS:], rcond=None)
    return 0.5 * np.sum(response**2) / period


def main():
    if len(sys.argv) != 3:
        raise SystemExit("usage: pll_variance.py LOG POINT_MASK")
    mask = int(sys.argv[2], 16)
    expected = {index for index in range(len(POINTS)) if mask >> index & 1}
    if not expected or mask >> len(POINTS):
        raise SystemExit(f"point mask {sys.argv[2]} names no point or an unknown one")
    setup, points, rows = read_log(sys.argv[1])
    period = setup["tcoh_s"]
    segments = int(setup["segments"])
    segment_updates = int(setup["segment_updates"])
    if abs(setup["pll_bw_hz"] - BANDWIDTH_HZ) > 1e-9:
        raise SystemExit(f"run used a {setup['pll_bw_hz']} Hz PLL, the target is at {BANDWIDTH_HZ} Hz")
    if segments < MIN_SEGMENTS or segment_updates < SETTLE_UPDATES + MIN_SEGMENT_UPDATES:
        raise SystemExit(f"{segments} segments of {segment_updates} updates are too few")
    t95 = t_quantile(segments - 1)

    passed = failed = 0
    seen = set()
    print(
        f"T = {period * 1e3:.1f} ms, Bn = {BANDWIDTH_HZ:.1f} Hz, {segments} independent segments "
        f"of {segment_updates} updates a point, the first {SETTLE_UPDATES} of each dropped"
    )
    print("Ratio is measured variance over the formula, with a 95% interval from the segment means.")
    print(
        "C/N0  rate  code      measured  formula  ratio  95% interval    slips  Bn(var)  "
        "Bn(impulse)  code rms  prompt loss  ratio/loss  verdict"
    )
    for point in sorted(points):
        cn0_db, rate, dll, held = points[point]
        label = f"{cn0_db:4.1f}  {rate:+4.1f}  {'held ' if held else f'{dll:3.1f} Hz'}"
        if point not in expected or points[point] != POINTS[point]:
            print(f"{label}  point {point} was not asked for or has other settings  FAIL")
            failed += 1
            continue
        data = rows[point]
        segment_index = data[:, 0].astype(int)
        update_index = data[:, 1].astype(int)
        if len(data) != segments * segment_updates or sorted(set(segment_index)) != list(
            range(segments)
        ):
            print(f"{label}  {len(data)} updates in {len(set(segment_index))} segments  FAIL")
            failed += 1
            continue
        seen.add(point)
        kept = data[update_index >= SETTLE_UPDATES]
        kept_segment = segment_index[update_index >= SETTLE_UPDATES]
        unwrapped = kept[:, 2]
        code_error = kept[:, 3]
        discriminator = kept[:, 4] / 65536.0
        error = wrap(unwrapped)
        slips = sum(
            int(np.count_nonzero(np.diff(np.round(unwrapped[kept_segment == s]))))
            for s in range(segments)
        )

        cn0 = 10.0 ** (cn0_db / 10.0)
        formula = BANDWIDTH_HZ / cn0 * (1.0 + 1.0 / (2.0 * period * cn0))
        # Batch means: one variance per independent segment
        batch = np.array(
            [np.var(2 * np.pi * error[kept_segment == s]) for s in range(segments)]
        ) / formula
        ratio = batch.mean()
        half_width = t95 * batch.std(ddof=1) / np.sqrt(segments)
        low, high = ratio - half_width, ratio + half_width
        if low >= 1.0 - TOLERANCE and high <= 1.0 + TOLERANCE:
            verdict = "PASS"
        elif high < 1.0 - TOLERANCE or low > 1.0 + TOLERANCE:
            verdict = "FAIL"
        else:
            verdict = "FAIL (interval crosses the limit, more updates needed)"
        ok = verdict == "PASS"
        passed += ok
        failed += not ok

        # Loop noise bandwidth two ways, from the discriminator noise it was fed
        noise = wrap(discriminator - error)
        bn_variance = np.var(error) / (2.0 * period * np.var(noise))
        bn_impulse = np.mean(
            [
                impulse_bandwidth(error[kept_segment == s], noise[kept_segment == s], period)
                for s in range(min(segments, 8))
            ]
        )

        # Prompt power lost to the code error, in dB, and the ratio with that loss taken out
        amplitude = np.clip(1.0 - np.abs(code_error), 0.0, 1.0)
        loss = np.mean(amplitude**2)
        prompt_loss = -10.0 * np.log10(loss)
        print(
            f"{label}  {ratio * formula:.5f}  {formula:.5f}  {ratio:5.3f}  "
            f"[{low:5.3f}, {high:5.3f}]  {slips:5d}  {bn_variance:7.2f}  {bn_impulse:11.2f}  "
            f"{np.sqrt(np.mean(code_error**2)):8.4f}  {prompt_loss:8.2f} dB  "
            f"{ratio * loss:10.3f}  {verdict}"
        )
        # One line a missed point, the only failure that the suite runner excuses in a listed entry
        if not ok:
            print(
                f"MISSED PLL variance at {cn0_db:.1f} dB-Hz, {rate:+.1f} Hz/s, "
                f"{'code held' if held else f'{dll:.1f} Hz DLL'}: {ratio:.3f} of the formula, "
                f"95% interval {low:.3f} to {high:.3f}, limit {1.0 - TOLERANCE:.2f} to "
                f"{1.0 + TOLERANCE:.2f}"
            )

        # Stimulus checks: prompt noise power and shape, and independence of the segments
        prompt_noise = np.concatenate([kept[:, 6], kept[:, 7]])
        noise_variance = np.var(prompt_noise)
        kurtosis = np.mean((prompt_noise - prompt_noise.mean()) ** 4) / noise_variance**2
        neighbours = np.corrcoef(batch[:-1], batch[1:])[0, 1]
        cordic = np.sqrt(np.mean(wrap(discriminator - kept[:, 5]) ** 2)) * 65536
        print(
            f"      prompt noise {noise_variance:.4f} of nominal, kurtosis {kurtosis:.3f}, "
            f"mean error {2 * np.pi * error.mean():+.4f} rad, neighbouring segments "
            f"correlate {neighbours:+.2f}, CORDIC minus atan2 {cordic:.2f} LSB rms"
        )
        if abs(noise_variance - 1.0) > 0.05 or abs(kurtosis - 3.0) > 0.1:
            print("      FAIL prompt noise off nominal")
            failed += 1

    for point in sorted(expected - seen):
        cn0_db, rate, dll, held = POINTS[point]
        print(f"{cn0_db:4.1f}  {rate:+4.1f}  DLL {dll:3.1f} Hz  no figure  FAIL")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
