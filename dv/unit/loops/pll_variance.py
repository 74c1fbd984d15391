#!/usr/bin/env python3
"""PLL phase-error variance from the closed-loop run of the loops unit."""
import sys

import numpy as np

SETTLE_UPDATES = 250
MIN_UPDATES = 2000
TOLERANCE = 0.15
BANDWIDTH_HZ = 10.0
# (C/N0 dB-Hz, Doppler rate Hz/s, DLL bandwidth Hz, code held aligned)
EXPECTED_POINTS = {
    (cn0, rate, dll, float(dll == 0.0))
    for cn0 in (25.0, 30.0)
    for rate in (0.0, -1.0)
    for dll in (0.0, 2.0)
}
IMPULSE_TAPS = 60
BATCHES = 20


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
            elif words[0] == "point":
                fields = dict(zip(words[2::2], words[3::2]))
                points[int(words[1])] = tuple(
                    float(fields[key]) for key in ("cn0", "rate", "dll_bw_hz", "code_held")
                )
                rows[int(words[1])] = []
            elif words[0] == "u" and len(words) == 10:
                rows[int(words[1])].append([float(word) for word in words[3:]])
            elif words[0] == "end" and len(words) == 3:
                errors = int(words[2])
            else:
                raise SystemExit(f"{path}:{number}: unparsed line: {line.strip()}")
    if errors is None:
        raise SystemExit(f"{path}: the run did not finish")
    if errors != 0:
        raise SystemExit(f"{path}: the testbench counted {errors} errors")
    for key in ("tcoh_s", "pll_bw_hz"):
        if key not in setup:
            raise SystemExit(f"{path}: setup value {key} is missing")
    return setup, points, {point: np.array(data) for point, data in rows.items()}


# Sample variance of a correlated Gaussian series, relative 1-sigma
def relative_error(series):
    centred = series - series.mean()
    count = len(centred)
    lags = min(200, count // 10)
    autocorrelation = np.array(
        [np.dot(centred[: count - lag], centred[lag:]) for lag in range(lags)]
    ) / np.dot(centred, centred)
    return np.sqrt(2.0 / count * (1.0 + 2.0 * np.sum(autocorrelation[1:] ** 2)))


def batch_error(series):
    batches = np.array_split(series, BATCHES)
    variances = np.array([np.mean(batch**2) for batch in batches])
    return variances.std(ddof=1) / np.sqrt(BATCHES) / variances.mean()


# Least-squares impulse response from discriminator noise to phase error
def impulse_bandwidth(error, noise, period):
    count = len(error)
    columns = [np.concatenate([np.zeros(lag), noise[: count - lag]]) for lag in range(IMPULSE_TAPS)]
    design = np.stack(columns, axis=1)[IMPULSE_TAPS:]
    response, *_ = np.linalg.lstsq(design, error[IMPULSE_TAPS:], rcond=None)
    return 0.5 * np.sum(response**2) / period


def main():
    if len(sys.argv) != 2:
        raise SystemExit("usage: pll_variance.py LOG")
    setup, points, rows = read_log(sys.argv[1])
    period = setup["tcoh_s"]
    if abs(setup["pll_bw_hz"] - BANDWIDTH_HZ) > 1e-9:
        raise SystemExit(f"run used a {setup['pll_bw_hz']} Hz PLL, the target is at {BANDWIDTH_HZ} Hz")

    passed = failed = 0
    seen = set()
    print(
        f"T = {period * 1e3:.1f} ms, Bn = {BANDWIDTH_HZ:.1f} Hz, "
        f"first {SETTLE_UPDATES} updates dropped, variances in rad^2"
    )
    print(
        "C/N0  rate  code     updates  measured  formula  ratio  1-sigma  slips  "
        "Bn(var)  Bn(impulse)  code rms  prompt loss  verdict"
    )
    for point in sorted(points):
        cn0_db, rate, dll, held = points[point]
        label = f"{cn0_db:4.1f}  {rate:+4.1f}  {'held' if held else f'{dll:3.1f} Hz'}"
        data = rows[point]
        if len(data) < SETTLE_UPDATES + MIN_UPDATES:
            print(f"{label}  only {len(data)} updates  FAIL")
            failed += 1
            continue
        seen.add(points[point])
        data = data[SETTLE_UPDATES:]
        unwrapped = data[:, 0]
        code_error = data[:, 1]
        discriminator = data[:, 2] / 65536.0
        error = wrap(unwrapped)
        slips = int(np.count_nonzero(np.diff(np.round(unwrapped))))

        measured = np.var(2 * np.pi * error)
        cn0 = 10.0 ** (cn0_db / 10.0)
        formula = BANDWIDTH_HZ / cn0 * (1.0 + 1.0 / (2.0 * period * cn0))
        ratio = measured / formula
        sigma = max(relative_error(error), batch_error(error - error.mean()))

        # Loop noise bandwidth two ways, from the discriminator noise it was fed
        noise = wrap(discriminator - error)
        bn_variance = np.var(error) / (2.0 * period * np.var(noise))
        bn_impulse = impulse_bandwidth(error, noise, period)

        # Prompt power lost to the code error, in dB
        prompt_loss = -10.0 * np.log10(np.mean(np.clip(1.0 - np.abs(code_error), 0.0, 1.0)) ** 2)

        ok = abs(ratio - 1.0) <= TOLERANCE
        passed += ok
        failed += not ok
        print(
            f"{label}  {len(error):7d}  {measured:.5f}  {formula:.5f}  {ratio:5.3f}  "
            f"{sigma:7.3f}  {slips:5d}  {bn_variance:7.2f}  {bn_impulse:11.2f}  "
            f"{np.sqrt(np.mean(code_error**2)):8.4f}  {prompt_loss:8.2f} dB  "
            f"{'PASS' if ok else 'FAIL'}"
        )

        # Stimulus checks
        noise_variance = np.var(np.concatenate([data[:, 4], data[:, 5]]))
        cordic = np.sqrt(np.mean(wrap(discriminator - data[:, 3]) ** 2)) * 65536
        print(
            f"      prompt noise {noise_variance:.4f} of nominal, mean error "
            f"{2 * np.pi * error.mean():+.4f} rad, CORDIC minus atan2 {cordic:.2f} LSB rms"
        )
        if abs(noise_variance - 1.0) > 0.05:
            print("      FAIL prompt noise variance off nominal")
            failed += 1

    for cn0_db, rate, dll, held in sorted(EXPECTED_POINTS - seen):
        print(f"{cn0_db:4.1f}  {rate:+4.1f}  DLL {dll:3.1f} Hz  no figure  FAIL")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
