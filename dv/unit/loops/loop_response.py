#!/usr/bin/env python3
"""Noise bandwidth and poles of the linearized carrier and code loops, with the specification's gains."""
import argparse
import csv
import math
import sys

import numpy as np

SAMPLE_RATE = 40.92e6
BLOCK = 1024


# Pseudo-floating arithmetic of the Gains section
def bitlen(v):
    return int(v).bit_length()


def norm(v):
    if v == 0:
        return (0, 0)
    n = bitlen(v)
    return (v >> (n - 16) if n >= 16 else v << (16 - n), n - 16)


def mul(a, b):
    p = a[0] * b[0]
    if p >= 1 << 31:
        return (p >> 16, a[1] + b[1] + 16)
    return ((p >> 15) & 0xFFFF, a[1] + b[1] + 15)


def value(g):
    return g[0] * 2.0 ** g[1]


def load_table(path):
    with open(path) as f:
        rows = list(csv.reader(f))[1:]
    return [[int(v) for v in row[1:]] for row in rows]


def coefficient(table, j, column):
    i, f = j >> 4, j & 15
    v = table[i][column]
    if i < len(table) - 1:
        v += ((table[i + 1][column] - v) * f) >> 4
    m, e = norm(v)
    return (m, e - 14)


def terms(bw, samples):
    u = mul(norm(bw), (53740, -44))
    x = mul(u, norm(samples))
    ux = mul(u, x)
    if x[1] + 10 >= 0:
        j = 256
    else:
        j = min(256, ((x[0] >> -(x[1] + 10)) + 1) >> 1)
    return u, x, ux, j


def gains(table, pll_bw, fll_bw, dll_bw, samples, sigma=(32768, -15)):
    """Gains in NCO cycles (chips) per sample per cycle (chip) of discriminator."""
    u, x, ux, j = terms(pll_bw, samples)
    g = [mul(coefficient(table, j, 0), u), mul(coefficient(table, j, 1), ux),
         mul(coefficient(table, j, 2), mul(ux, x))]
    u, x, ux, j = terms(fll_bw, samples)
    h = [mul(coefficient(table, j, 3), u), mul(coefficient(table, j, 4), ux)]
    u, x, ux, j = terms(dll_bw, samples)
    k = [mul(mul(coefficient(table, j, 3), u), sigma), mul(mul(coefficient(table, j, 4), ux), sigma)]
    return [value(v) for v in g], [value(v) for v in h], [value(v) for v in k]


class Loop:
    """Linear carrier loop (PLL with FLL assist) or code loop at interval N.

    The input is the phase noise of the prompt in cycles (chips), the output
    the mean NCO phase over each interval. An update takes effect lag samples
    into the next interval, so the first lag samples of an interval still run
    at the word before it.
    """

    def __init__(self, g, h, samples, lag=0, code=False):
        self.g = g
        self.h = h
        self.n = samples
        self.lag = lag
        self.code = code

    # state: phase at the interval start, word of the tail, word of the head,
    # F (or C), R, the previous discriminator
    def step(self, state, noise):
        phase, word, head, freq, rate, previous = state
        n, lag = self.n, self.lag
        mean = phase + (head * (lag * lag / 2 + lag * (n - lag)) + word * (n - lag) ** 2 / 2) / n
        end = phase + head * lag + word * (n - lag)
        error = noise - mean
        if self.code:
            # rate and previous take no part, so they are held at 0
            freq += self.g[1] * error
            new_word = freq + self.g[0] * error
            rate = previous = 0.0
        else:
            change = error - previous
            rate += self.g[2] * error + self.h[1] * change
            freq += self.g[1] * error + self.h[0] * change + rate
            new_word = freq + self.g[0] * error
        return np.array([end, new_word, word, freq, rate, error]), mean

    def matrices(self):
        size = 6
        a = np.zeros((size, size))
        c = np.zeros(size)
        for k in range(size):
            basis = np.zeros(size)
            basis[k] = 1.0
            a[:, k], c[k] = self.step(basis, 0.0)
        b, d = self.step(np.zeros(size), 1.0)
        return a, b, c, d

    def poles(self):
        # the phase at the interval start is a pure integrator of the words
        # and the head word is a delay, so a lag of 0 leaves a pole at 0
        return np.linalg.eigvals(self.matrices()[0])

    def impulse_bandwidth(self, updates):
        state = np.zeros(6)
        total = 0.0
        for k in range(updates):
            state, mean = self.step(state, 1.0 if k == 0 else 0.0)
            total += mean * mean
        return 0.5 * total

    def spectrum_bandwidth(self, points=1 << 16):
        """Bn*T as half the mean of |H|^2 over the unit circle."""
        a, b, c, d = self.matrices()
        size = a.shape[0]
        total = 0.0
        for w in (np.arange(points) + 0.5) * 2 * math.pi / points:
            z = np.exp(1j * w)
            response = c @ np.linalg.solve(z * np.eye(size) - a, b) + d
            total += abs(response) ** 2
        return 0.5 * total / points

    def noise_bandwidth(self, updates, seed):
        """Bn*T from the output variance for white input noise, var = 2 Bn T sigma^2."""
        rng = np.random.default_rng(seed)
        noise = rng.normal(0.0, 1.0e-3, updates)
        state = np.zeros(6)
        out = np.empty(updates)
        for k in range(updates):
            state, out[k] = self.step(state, noise[k])
        settled = out[updates // 10:]
        return np.var(settled) / np.var(noise) / 2.0


def assisted(table, args):
    print("PLL with FLL assist, linearized, gains of the specification")
    print(f"{'T ms':>6} {'PLL Hz':>7} {'FLL Hz':>7} {'largest pole':>13} {'Bn Hz impulse':>14} "
          f"{'Bn Hz |H|^2':>12} {'Bn Hz noise':>12} {'Bn Hz no FLL':>13}")
    failed = False
    for samples in (40920, 818400):
        for pll, fll in ((80, 40), (80, 0), (40, 40), (80, 80)):
            g, h, _ = gains(table, pll, fll, 0, samples)
            loop = Loop(g, h, samples)
            alone = Loop(g, [0.0, 0.0], samples)
            period = samples / SAMPLE_RATE
            radius = max(abs(loop.poles()))
            impulse = loop.impulse_bandwidth(args.updates) / period
            spectrum = loop.spectrum_bandwidth() / period
            noise = loop.noise_bandwidth(args.noise_updates, 1) / period
            print(f"{period * 1e3:6.0f} {pll / 8:7.2f} {fll / 8:7.2f} {radius:13.5f} {impulse:14.3f} "
                  f"{spectrum:12.3f} {noise:12.3f} {alone.impulse_bandwidth(args.updates) / period:13.3f}")
            if radius >= 1.0 or abs(spectrum / impulse - 1.0) > 0.01:
                failed = True
    return failed


def lag(table, args):
    print("Update taking effect at the next block, worst lag of 1,024 samples")
    print(f"{'loop':>4} {'N':>8} {'bw':>4} {'Bn*T':>7} {'Bn ratio, lag 0':>16} {'lag 1024':>9} "
          f"{'largest pole':>13}")
    for code in (False, True):
        for samples, bw in ((2046, 255), (40920, 80), (40920, 255), (818400, 80), (818400, 200)):
            target = bw / 8 * samples / SAMPLE_RATE
            g, h, k = gains(table, bw, 0, bw, samples)
            first = k if code else g
            ratios = []
            for delay in (0, BLOCK):
                loop = Loop(first, [0.0, 0.0], samples, delay, code)
                ratios.append(loop.impulse_bandwidth(args.updates) / target)
            radius = max(abs(Loop(first, [0.0, 0.0], samples, BLOCK, code).poles()))
            print(f"{'DLL' if code else 'PLL':>4} {samples:8d} {bw:4d} {target:7.4f} {ratios[0]:16.4f} "
                  f"{ratios[1]:9.4f} {radius:13.5f}")
    print("Largest Bn*T that the u8 bandwidth field reaches, 255 / 8 Hz:")
    for samples in (2046, 40920, 818400):
        print(f"  N = {samples}: {min(255 * samples, 163680000) / 8 / SAMPLE_RATE:.4f}")
    return False


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/unit/loops/loop_gain_table.csv")
    parser.add_argument("--updates", type=int, default=20000)
    parser.add_argument("--noise-updates", type=int, default=200000)
    parser.add_argument("what", choices=["assisted", "lag"])
    args = parser.parse_args()
    table = load_table(args.table)
    failed = assisted(table, args) if args.what == "assisted" else lag(table, args)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
