#!/usr/bin/env python3
"""Writes the event script for the model self-test.

The expected records come from a NumPy computation of the per-sample
arithmetic that is separate from the SystemVerilog model. It works on whole
blocks at once: code position by integer division of the accumulated
fraction, mask index as chip mod 33, and interval sums as vector sums over
the samples between epochs.
"""
import argparse

import numpy as np

BLOCK = 1024
HISTORY = 31
SLACK = 64
M32 = (1 << 32) - 1
M64 = (1 << 64) - 1

COS = [16, 15, 14, 12, 10, 8, 5, 2, -2, -5, -8, -10, -12, -14, -15, -16,
       -16, -15, -14, -12, -10, -8, -5, -2, 2, 5, 8, 10, 12, 14, 15, 16]
SIN = [2, 5, 8, 10, 12, 14, 15, 16, 16, 15, 14, 12, 10, 8, 5, 2,
       -2, -5, -8, -10, -12, -14, -15, -16, -16, -15, -14, -12, -10, -8, -5, -2]

OP_ACQ, OP_TRK, OP_RECFG, OP_STOP, OP_LATCH = 0x01, 0x03, 0x05, 0x06, 0x07
REC_ACK, REC_DUMP, REC_UPDATE, REC_SWAP, REC_LATCH, REC_OVERFLOW = 1, 2, 3, 4, 5, 6
ACK_OK, ACK_BAD_OPCODE, ACK_BAD_SPACING, ACK_BAD_STATE = 0x00, 0x10, 0x16, 0x18
ACK_BAD_CHANNEL, ACK_BAD_DESCRIPTOR, ACK_BAD_CODE, ACK_BAD_TCOH = 0x11, 0x12, 0x13, 0x14
ACK_BAD_BANDWIDTH, ACK_BAD_REF_TIME, ACK_NOT_WIPED, ACK_TAG_NOT_FOUND = 0x15, 0x17, 0x19, 0x1a
ACK_BAD_RATE = 0x1d
OP_ABORT, OP_SYNC = 0x02, 0x04


def check_tables():
    i = np.arange(32)
    cos = np.round(16 * np.cos(2 * np.pi * (i + 0.5) / 32)).astype(int)
    sin = np.round(16 * np.sin(2 * np.pi * (i + 0.5) / 32)).astype(int)
    assert list(cos) == COS and list(sin) == SIN


def put(rec, lo, width, value):
    mask = ((1 << width) - 1) << lo
    return (rec & ~mask) | ((value << lo) & mask)


def header(rtype, channel, gen, time, flags=0):
    rec = put(0, 0, 8, rtype)
    rec = put(rec, 8, 8, channel)
    rec = put(rec, 16, 16, gen)
    rec = put(rec, 64, 48, time)
    return put(rec, 112, 16, flags)


def get(rec, lo, width):
    return (rec >> lo) & ((1 << width) - 1)


def first_block(t_push):
    if t_push <= SLACK + 2 * BLOCK:
        return 0
    return -(-(t_push - SLACK) // BLOCK) - 2


def must_block(t_ack):
    return (t_ack + SLACK) // BLOCK


# Loop arithmetic ---------------------------------------------------------

ANGLES = [131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
          652, 326, 163, 81, 41, 20, 10, 5]


def load_gains(path):
    rows = np.loadtxt(path, delimiter=",", skiprows=1, dtype=np.int64)
    assert rows.shape == (17, 6) and list(rows[:, 0]) == list(range(17))
    return {name: [int(r[1 + k]) for r in rows]
            for k, name in enumerate(["P1", "P2", "P3", "S1", "S2"])}


def coefficient(column, j):
    """Table coefficient at index j, interpolated between rows 1/32 of Bn*T apart."""
    i, f = j >> 4, j % 16
    v = column[i] if i == 16 else column[i] + (((column[i + 1] - column[i]) * f) >> 4)
    m, e = pf(v)
    return (m, e - 14)


def cordic_ratio(y, x):
    z = 0
    for i in range(16):
        if y >= 0:
            y, z = y - (x >> i), z + (1 << (18 - i))
        else:
            y, z = y + (x >> i), z - (1 << (18 - i))
    return (z + 4) >> 3


def interval_ratios(n, n_next):
    """a = n_next / n and b = n / n_next as gains."""
    if n_next in (n, 0):
        return (32768, -15), (32768, -15)
    mn, en = pf(n_next)
    mc, ec = pf(n)
    a = pf_mul(pf(cordic_ratio(mn, mc)), (32768, en - ec - 30))
    b = pf_mul(pf(cordic_ratio(mc, mn)), (32768, ec - en - 30))
    return a, b


def scale_state(v, g):
    """64-bit state times a gain in four 16-bit pieces."""
    total = 0
    for k in range(4):
        piece = s_wrap((v >> 48) & 0xFFFF, 16) if k == 3 else (v >> (16 * k)) & 0xFFFF
        shift = g[1] + 16 * k
        product = piece * g[0]
        total += product << shift if shift >= 0 else product >> -shift
    return s64(total % (1 << 64))


def scale16(values):
    """Common shift that brings the largest magnitude to 15 bits."""
    shift = max(abs(v) for v in values).bit_length() - 15
    return [v >> shift if shift > 0 else v << -shift for v in values]


def s_wrap(v, bits):
    v &= (1 << bits) - 1
    return v - (1 << bits) if v >> (bits - 1) else v


def cordic_vector(a, b, four_quadrant):
    x, y, z = 4 * a, 4 * b, 0
    if x < 0:
        x, y = -x, -y
        z = 1 << 19 if four_quadrant else 0
    for i, step in enumerate(ANGLES):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - step
        x, y = s_wrap(x, 20), s_wrap(y, 20)
    return s_wrap((((z + 8) % (1 << 20)) >> 4), 16), x & ((1 << 19) - 1)


def cordic_divide(me, ml):
    total, diff = me + ml, me - ml
    if total == 0:
        return 0
    x, y, z = total >> 1, diff >> 1, 0
    for i in range(16):
        if y >= 0:
            y, z = y - (x >> i), z + (1 << (18 - i))
        else:
            y, z = y + (x >> i), z - (1 << (18 - i))
    return min(32767, max(-32768, (z + 4) >> 3))


def pf(v):
    if v == 0:
        return (0, 0)
    n = v.bit_length()
    return (v >> (n - 16) if n >= 16 else v << (16 - n), n - 16)


def pf_mul(a, b):
    p = a[0] * b[0]
    if p >= 1 << 31:
        return (p >> 16, a[1] + b[1] + 16)
    return ((p >> 15) % (1 << 16), a[1] + b[1] + 15)


def gain_apply(d, g):
    k = g[1] + 48
    prod = d * g[0]
    return (prod << k) % (1 << 64) if k >= 0 else prod >> -k


def loop_row(bw, n):
    u = pf_mul(pf(bw), (53740, -44))
    x = pf_mul(u, pf(n))
    ux = pf_mul(u, x)
    if x[1] + 10 >= 0:
        j = 256
    else:
        j = min(256, ((x[0] >> -(x[1] + 10)) + 1) >> 1)
    return u, x, ux, j


def s64(v):
    return s_wrap(v, 64)


def sat(v):
    return max(-(1 << 63), min((1 << 63) - 1, v))


class Loops:
    def __init__(self, gains):
        self.g = gains
        self.valid = False
        self.e_prev = 0
        self.limited = 0
        self.clipped = {"filter": 0, "aiding": 0, "word": 0, "released": 0}

    def update(self, dump, bws, n, n_next, d1, task, ratio, modulation, length):
        flags = get(dump, 112, 16)
        code_rate = get(dump, 480, 32)
        wiped = (flags >> 3) & 1
        sums = [s_wrap(get(dump, 128 + 32 * k, 32), 32) for k in range(10)]
        reseed = (flags >> 4) & 1 or not self.valid or self.task != task
        if reseed:
            self.f = s_wrap(get(dump, 448, 32), 32) << 32
            self.r = 0
            self.c = get(dump, 480, 32) << 32
            self.w_prev = get(dump, 448, 32)
            self.h_valid = False
        p = scale16([sums[4], sums[5]])
        el = scale16([sums[2], sums[3], sums[6], sums[7]])
        e_p, _ = cordic_vector(p[0], p[1], wiped)
        e_f = 0
        if self.h_valid and not flags & 1:
            dot = p[0] * self.h[0] + p[1] * self.h[1]
            cross = p[1] * self.h[0] - p[0] * self.h[1]
            cross, dot = scale16([cross, dot])
            e_f, _ = cordic_vector(dot, cross, wiped)
        _, me = cordic_vector(el[0], el[1], True)
        _, ml = cordic_vector(el[2], el[3], True)
        e_d = cordic_divide(me, ml)
        if (flags >> 1) & 1:
            e_p = e_f = e_d = 0
        a, b = interval_ratios(n, n_next)
        sigma = spacing_factor(modulation, d1, code_rate)
        epoch = get(dump, 64, 48) % (1 << 24)
        cut = (epoch - self.e_prev) % (1 << 24) if not reseed else 0
        missing = n - cut if (flags >> 1) & 1 and 0 < cut < n else 0

        u, x, ux, j = loop_row(bws[0], n)
        g1 = pf_mul(pf_mul(coefficient(self.g["P1"], j), u), b)
        g2 = pf_mul(coefficient(self.g["P2"], j), ux)
        g3 = pf_mul(coefficient(self.g["P3"], j), pf_mul(ux, x))
        u, x, ux, j = loop_row(bws[1], n)
        h1, h2 = pf_mul(coefficient(self.g["S1"], j), u), pf_mul(coefficient(self.g["S2"], j), ux)
        u, x, ux, j = loop_row(bws[2], n)
        k1 = pf_mul(pf_mul(pf_mul(coefficient(self.g["S1"], j), u), sigma), b)
        k2 = pf_mul(pf_mul(coefficient(self.g["S2"], j), ux), sigma)

        r = s64(self.r + gain_apply(e_p, g3) + gain_apply(e_f, h2))
        rescaled = scale_state(r, a)
        f = s64(self.f + gain_apply(e_p, g2) + gain_apply(e_f, h1) + ((r + rescaled) >> 1))
        if missing:
            q = pf_mul(pf(cordic_ratio(pf(missing)[0], pf(n)[0])),
                       (32768, pf(missing)[1] - pf(n)[1] - 30))
            f = s64(f - scale_state(r, q))
        wc = (s64(f + gain_apply(e_p, g1)) >> 32) & M32
        dw = s_wrap(wc - self.w_prev, 32)
        filtered = self.c + s64(gain_apply(e_d, k2))
        aided = sat(filtered) + dw * ratio
        c = sat(aided)
        total = c + s64(gain_apply(e_d, k1))
        self.clipped["filter"] += sat(filtered) != filtered
        self.clipped["aiding"] += c != aided
        self.clipped["word"] += sat(total) != total
        self.clipped["released"] += self.c == (1 << 63) - 1 and c < self.c
        # only the word is limited, c keeps its value
        limit = min((1 << 31) - 1, length << 22)
        wr = max(1, sat(total) >> 32)
        if wr > limit:
            wr = limit
            self.limited += 1
        self.r, self.f, self.c, self.w_prev, self.e_prev = rescaled, f, c, wc, epoch
        self.h, self.h_valid, self.valid, self.task = p, True, True, task

        upd = header(REC_UPDATE, get(dump, 8, 8), get(dump, 16, 16), get(dump, 64, 48),
                     flags & ~0x20)
        upd = put(upd, 128, 32, wc)
        upd = put(upd, 160, 32, wr)
        upd = put(upd, 192, 32, e_p & M32)
        upd = put(upd, 224, 32, e_f & M32)
        upd = put(upd, 256, 32, e_d & M32)
        upd = put(upd, 320, 38, (get(dump, 64, 48) >> 10) + 1)
        return (wc, wr), upd


def spacing_factor(modulation, d1, code_rate):
    """DLL spacing factor; the unused modulation 3 takes the BOC(1,1) constant."""
    p_spacing = d1 * (code_rate >> 16)
    if modulation == 0:
        return (min(65535, max(4096, 65536 - p_spacing)), -15)
    lobe = 24164 if modulation == 2 else 43691
    return (min(65535, max(256, lobe - 2 * p_spacing)), -16)


def spec_example(gains):
    """Figures of the worked examples in the Loop arithmetic section."""
    u, x, ux, j = loop_row(80, 40920)
    assert u == (33587, -37) and x == (41942, -22) and j == 5, (u, x, j)
    g1 = pf_mul(coefficient(gains["P1"], j), u)
    g2 = pf_mul(coefficient(gains["P2"], j), ux)
    g3 = pf_mul(coefficient(gains["P3"], j), pf_mul(ux, x))
    assert gain_apply(1043, g3) == 14_062_247 and gain_apply(1043, g2) == 1_235_012_128
    a, b = interval_ratios(40920, 818400)
    assert a == (40961, -11) and b == (52430, -20) and pf_mul(g1, b) == (40320, -40), (a, b)
    assert spacing_factor(0, 4, 107_374_182) == (58984, -15)
    assert spacing_factor(1, 4, 107_374_182) == (30587, -16)
    assert spacing_factor(2, 2, 107_374_182) == (17612, -16)


class Scenario:
    def __init__(self, name, rng, modulation, length, spc, tcoh, d1, d2, blocks,
                 recfg=None, latch_after=None, channel=3, bws=(80, 40, 16), update_records=True,
                 gap_block=None, block_aligned=False):
        self.name = name
        self.rng = rng
        self.modulation = modulation
        self.length = length
        self.spc = spc
        self.tcoh = tcoh
        self.d1, self.d2 = d1, d2
        self.blocks = blocks
        self.recfg = recfg            # (after block, d1, d2, tcoh)
        self.latch_after = latch_after
        self.channel = channel
        self.bws = bws
        self.update_records = update_records
        self.slot = int(rng.integers(0, 200))
        self.code = rng.integers(0, 2, length)
        self.boc_mask = int(rng.integers(0, 1 << 33))
        self.chip_rate = int((1 << 32) / spc) - int(rng.integers(0, 1 << 20))
        self.if_word = int(rng.integers(0, 1 << 32))
        self.ratio = int(rng.integers(2_000_000, 3_000_000))
        self.doppler = int(rng.integers(-(1 << 22), 1 << 22))
        self.sref = int(rng.integers(0, 2 * BLOCK))
        self.chip_ref = int(rng.integers(0, length))
        self.frac_ref = int(rng.integers(0, 1 << 18))
        self.start_block = 2
        self.gen_base = 1
        self.gap_block = gap_block
        self.gap_offset = int(rng.integers(0, BLOCK))
        self.block_aligned = block_aligned
        self.reach = []
        if block_aligned:
            # exact rate and no Doppler put every epoch on a block's first sample, and with 256
            # chips at 4 samples a chip the rate is exactly len x 2^22, the highest TRK accepts
            self.chip_rate = 1 << 30
            self.doppler = 0
            self.sref = BLOCK * self.start_block
            self.chip_ref = 0
            self.frac_ref = 0
        n = blocks * BLOCK
        self.codes = rng.integers(0, 256, n).astype(np.int64)

    # levels of the 4-bit sign-magnitude codes
    def levels(self):
        def level(c):
            return (1 - 2 * (c >> 3)) * (2 * (c & 7) + 1)
        return level(self.codes >> 4), level(self.codes & 15)


def reference(sc, gains):
    """Block-by-block reference; returns records grouped by the block that produced them."""
    cos = np.array(COS)
    sin = np.array(SIN)
    level_i, level_q = sc.levels()
    code = np.array(sc.code)
    boc_bits = np.array([(sc.boc_mask >> m) & 1 for m in range(33)])
    length = sc.length

    rate = (sc.chip_rate + ((sc.doppler * sc.ratio) >> 32)) & M32
    carrier = (sc.if_word + sc.doppler) & M32
    delta = (BLOCK * sc.start_block - sc.sref) & M32
    position = (sc.chip_ref << 32) + (sc.frac_ref << 14) + rate * delta
    chip0 = (position >> 32) % length
    frac0 = position & M32

    out = {}
    gen = sc.gen_base
    phase = 0
    hist = np.zeros(HISTORY, dtype=np.int64)
    epoch0 = False
    accumulating = False
    periods = 0
    sums = np.zeros((5, 2), dtype=np.int64)
    first_gen = first_task = True
    gap = False
    d1, d2, tcoh = sc.d1, sc.d2, sc.tcoh
    words = (carrier, rate)
    prev_words = words
    swap_block = None
    swap_done = False
    if sc.recfg is not None:
        swap_block = must_block(BLOCK * (sc.recfg[0] + 1))
    latch_block = None if sc.latch_after is None else must_block(BLOCK * (sc.latch_after + 1))
    loops = Loops(gains)
    bws = sc.bws

    for b in range(sc.start_block, sc.blocks):
        recs = out.setdefault(b, [])
        wc, rc = words
        j = np.arange(BLOCK + HISTORY + 1, dtype=np.int64)

        # code positions, with this block's rate also past the block end
        acc = frac0 + rc * j
        chip_abs = chip0 + (acc >> 32)
        chip = chip_abs % length
        frac = acc & M32
        epoch = np.zeros(len(j), dtype=bool)
        epoch[1:] = (chip_abs[1:] // length) > (chip_abs[:-1] // length)
        epoch[0] = epoch0
        if sc.modulation == 0:
            sub = np.zeros(len(j), dtype=np.int64)
        elif sc.modulation == 1:
            sub = frac >> 31
        else:
            fine = ((12 * (frac >> 24)) >> 8) & 1
            sub = np.where(boc_bits[chip % 33] == 1, fine, frac >> 31)
        replica = np.concatenate([hist, (code[chip] ^ sub)[:BLOCK + HISTORY]])

        # carrier wipe
        steps = np.array([(phase + ((wc ^ (1 << 31)) - (1 << 31)) * k) & M64 for k in range(BLOCK)],
                         dtype=object)
        index = np.array([(int(p) & M32) >> 27 for p in steps])
        s0 = b * BLOCK
        li = level_i[s0:s0 + BLOCK]
        lq = level_q[s0:s0 + BLOCK]
        wiped_i = li * cos[index] + lq * sin[index]
        wiped_q = lq * cos[index] - li * sin[index]

        def tap_products(e1, e2):
            centre = HISTORY + np.arange(BLOCK)
            bits = [replica[centre + e2], replica[centre + e1], replica[centre],
                    replica[centre - e1], replica[centre - e2]]
            return [(1 - 2 * t) * wiped_i for t in bits], [(1 - 2 * t) * wiped_q for t in bits]

        products = tap_products(d1, d2)

        if latch_block == b:
            rec = header(REC_LATCH, sc.channel, gen, s0)
            rec = put(rec, 128, 64, phase)
            rec = put(rec, 192, 32, int(frac[0]))
            rec = put(rec, 224, 14, int(chip[0]))
            rec = put(rec, 256, 32, wc)
            rec = put(rec, 288, 32, rc)
            rec = put(rec, 320, 8, periods)
            recs.append(rec)

        if b == sc.gap_block:
            gap = True
        epochs = [int(e) for e in np.nonzero(epoch[:BLOCK])[0]]
        swap_at = None
        if swap_block is not None and not swap_done and b >= swap_block and epochs:
            swap_at = epochs[0]
        new_words = None
        cursor = 0
        for e in epochs + [BLOCK]:
            if accumulating:
                for t in range(5):
                    sums[t, 0] += int(products[0][t][cursor:e].sum())
                    sums[t, 1] += int(products[1][t][cursor:e].sum())
            if e == BLOCK:
                break
            cursor = e
            last = prev_words if e == 0 else words
            if accumulating:
                periods += 1
                closes = periods >= tcoh
                if closes or e == swap_at:
                    flags = (first_gen << 0) | ((not closes) << 1) | (gap << 2) | (first_task << 4)
                    gap = False
                    rec = header(REC_DUMP, sc.channel, gen, s0 + e, flags)
                    for t in range(5):
                        rec = put(rec, 128 + 64 * t, 32, int(sums[t, 0]) & M32)
                        rec = put(rec, 160 + 64 * t, 32, int(sums[t, 1]) & M32)
                    rec = put(rec, 448, 32, last[0])
                    rec = put(rec, 480, 32, last[1])
                    if not closes:
                        rec = put(rec, 112, 16, flags | 0x20)
                    recs.append(rec)
                    next_tcoh = sc.recfg[3] if e == swap_at else tcoh
                    new_words, upd = loops.update(rec, bws, tcoh * length * sc.spc,
                                                  next_tcoh * length * sc.spc, d1, 1, sc.ratio,
                                                  sc.modulation, length)
                    if sc.update_records:
                        recs.append(upd)
                    first_gen = first_task = False
                    periods = 0
                    sums[:] = 0
            else:
                accumulating = True
                periods = 0
            if e == swap_at:
                gen += 1
                d1, d2, tcoh = sc.recfg[1], sc.recfg[2], sc.recfg[3]
                bws = sc.recfg[4]
                first_gen = True
                periods = 0
                swap_done = True
                products = tap_products(d1, d2)
                rec = header(REC_SWAP, sc.channel, gen, s0 + e)
                rec = put(rec, 128, 4, 1)
                recs.append(rec)

        # state at the next block
        phase = (phase + ((wc ^ (1 << 31)) - (1 << 31)) * BLOCK) & M64
        frac0 = int(frac[BLOCK])
        chip0 = int(chip[BLOCK])
        epoch0 = bool(epoch[BLOCK])
        hist = replica[BLOCK:BLOCK + HISTORY].copy()
        prev_words = words
        if new_words is not None:
            words = new_words
    if sc.block_aligned and loops.limited == 0:
        raise SystemExit("%s: no code rate word reached len x 2^22" % sc.name)
    for kind in sc.reach:
        if loops.clipped[kind] == 0:
            raise SystemExit("%s: the code rate filter never reached %s saturation" % (sc.name, kind))
    return out


class Script:
    def __init__(self):
        self.lines = []
        self.seq = 0

    def record(self, rec):
        self.lines.append(("REC", rec))

    def reg(self, addr, data):
        self.lines.append("W %x %x" % (addr, data & M32))

    def push(self, cmd_id, opcode, args):
        self.lines.append("P %d %x %s" % (cmd_id, opcode, " ".join("%x" % (a & M32) for a in args)))


def ack(channel, gen, time, cmd_id, opcode, status, start_block=0):
    rec = header(REC_ACK, channel, gen, time)
    rec = put(rec, 128, 32, cmd_id | (opcode << 16) | (status << 24))
    return put(rec, 192, 38, start_block)


def emit(sc, gains, mutation=None):
    """Event lines of one scenario; mutation names a record fault to plant."""
    script = Script()
    script.lines.append("X")
    records = reference(sc, gains)
    ch = sc.channel

    # registers and code table
    script.reg(0x10, 0x2 if sc.update_records else 0x0)
    script.reg(0xA0, sc.boc_mask & M32)
    script.reg(0xA4, sc.boc_mask >> 32)
    script.reg(0x100, sc.spc | (sc.modulation << 8))
    script.reg(0x104, sc.chip_rate)
    script.reg(0x108, sc.if_word)
    script.reg(0x10C, sc.ratio)
    words = (sc.length + 63) // 64
    script.reg(0x90, sc.slot * 32)
    for w in range(words):
        value = sum(int(sc.code[64 * w + k]) << k for k in range(64) if 64 * w + k < sc.length)
        script.reg(0x94, value & M32)
        script.reg(0x98, value >> 32)

    # rejected commands, then the TRK
    acks = []
    script.push(0, OP_STOP, [5, 0, 0, 0, 0, 0])
    acks.append(ack(5, 0, 0, 0, OP_STOP, ACK_BAD_STATE))
    bad_spacing = [6, 100 | (3 << 16) | (1 << 24), 0, 0, 0, 1]
    script.push(1, OP_TRK, bad_spacing)
    acks.append(ack(6, 0, 0, 1, OP_TRK, ACK_BAD_SPACING))
    script.push(2, OP_ACQ, [0] * 6)
    # code length 0
    acks.append(ack(0, 0, 0, 2, OP_ACQ, ACK_BAD_CODE))
    script.push(3, 0x09, [0] * 6)
    acks.append(ack(0, 0, 0, 3, 0x09, ACK_BAD_OPCODE))
    trk = [ch | (sc.slot << 16), sc.length | (sc.d1 << 16) | (sc.d2 << 24),
           (sc.chip_ref << 18) | sc.frac_ref, sc.doppler, sc.sref,
           sc.tcoh | (sc.bws[0] << 8) | (sc.bws[1] << 16) | (sc.bws[2] << 24)]
    script.push(4, OP_TRK, trk)
    trk_status = ACK_BAD_SPACING if mutation == "ack_status" else ACK_OK
    acks.append(ack(ch, 1, 0, 4, OP_TRK, trk_status, sc.start_block))
    for rec in acks:
        script.record(rec)
    next_id = 5
    gen = 1

    for b in range(sc.blocks):
        t0 = b * BLOCK
        codes = "".join("%02x" % c for c in sc.codes[t0:t0 + BLOCK])
        gap_at = sc.gap_offset if b == sc.gap_block else -1
        script.lines.append("S %d %s %d" % (t0, codes, gap_at))
        now = t0 + BLOCK
        if sc.recfg is not None and b == sc.recfg[0]:
            _, d1, d2, tcoh, bws = sc.recfg
            script.push(next_id, OP_RECFG, [ch, (d1 << 16) | (d2 << 24), 0, 0, 0,
                                            tcoh | (bws[0] << 8) | (bws[1] << 16) | (bws[2] << 24)])
            script.record(ack(ch, gen, now, next_id, OP_RECFG, ACK_OK))
            next_id += 1
        if sc.latch_after is not None and b == sc.latch_after:
            script.push(next_id, OP_LATCH, [1 << ch, 0, 0, 0, 0, 0])
            script.record(ack(0, 0, now, next_id, OP_LATCH, ACK_OK))
            next_id += 1
        for rec in records.get(b - 1, []):
            if get(rec, 0, 8) == REC_SWAP:
                gen = get(rec, 16, 16)
            script.record(rec)

    # plant the fault on one record of the channel
    recs = [n for n, line in enumerate(script.lines) if isinstance(line, tuple)]
    dumps = [n for n in recs if get(script.lines[n][1], 0, 8) == REC_DUMP]
    target = dumps[len(dumps) // 2]
    if mutation == "prompt_i":
        rec = script.lines[target][1]
        script.lines[target] = ("REC", put(rec, 256, 32, (get(rec, 256, 32) + 1) & M32))
    elif mutation == "drop_dump":
        script.lines[target] = None
    elif mutation == "duplicate_dump":
        script.lines.insert(target, script.lines[target])
    elif mutation == "dump_generation":
        rec = script.lines[target][1]
        script.lines[target] = ("REC", put(rec, 16, 16, get(rec, 16, 16) + 1))
    elif mutation == "dump_flags":
        rec = script.lines[target][1]
        script.lines[target] = ("REC", put(rec, 112, 16, get(rec, 112, 16) ^ 0x4))
    elif mutation == "carrier_word":
        rec = script.lines[target][1]
        script.lines[target] = ("REC", put(rec, 448, 32, get(rec, 448, 32) ^ 1))
    elif mutation in ("swap_version", "swap_late", "latch_phase", "update_block", "update_pll"):
        kind = {"swap_version": REC_SWAP, "swap_late": REC_SWAP, "latch_phase": REC_LATCH,
                "update_block": REC_UPDATE, "update_pll": REC_UPDATE}[mutation]
        hits = [n for n in recs if get(script.lines[n][1], 0, 8) == kind]
        n = hits[len(hits) // 2] if kind == REC_UPDATE else hits[0]
        rec = script.lines[n][1]
        if mutation == "swap_version":
            rec = put(rec, 128, 4, 2)
        elif mutation == "swap_late":
            rec = put(rec, 64, 48, get(rec, 64, 48) + 1)
        elif mutation == "latch_phase":
            rec = put(rec, 128, 32, (get(rec, 128, 32) + 1) & M32)
        elif mutation == "update_pll":
            rec = put(rec, 192, 32, (get(rec, 192, 32) + 1) & M32)
        else:
            rec = put(rec, 320, 38, get(rec, 320, 38) + 1)
        script.lines[n] = ("REC", rec)
    elif mutation == "rate_wrap":
        top = next(n for n in recs if get(script.lines[n][1], 0, 8) == REC_UPDATE and
                   get(script.lines[n][1], 160, 32) == (1 << 31) - 1)
        script.lines[top] = ("REC", put(script.lines[top][1], 160, 32, 1))

    # A DUMP and its UPDATE lost to a write error keep their sequence numbers, dropped behind a
    # full FIFO they take none; either way an OVERFLOW record follows a few records later
    if mutation in ("write_error", "ring_drop", "overflow_short"):
        update = next(n for n in recs if n > target and get(script.lines[n][1], 0, 8) == REC_UPDATE)
        numbered = mutation != "ring_drop"
        script.lines[target] = ("LOST", numbered)
        script.lines[update] = ("LOST", numbered)
        later = [n for n in recs if n > update][3]
        count = 1 if mutation == "overflow_short" else 2
        script.lines.insert(later, ("REC", put(header(REC_OVERFLOW, 0, 0, 0), 128, 32, count)))

    final = []
    script.seq = 0
    skip_seq = mutation == "sequence"
    for line in script.lines:
        if line is None:
            continue
        if line[0] == "LOST":
            script.seq += 1 if line[1] else 0
            continue
        if isinstance(line, tuple):
            if skip_seq and get(line[1], 0, 8) == REC_DUMP:
                script.seq += 1
                skip_seq = False
            rec = put(line[1], 32, 32, script.seq)
            script.seq += 1
            final.append("R %0128x" % rec)
        else:
            final.append(line)
    final.append("F")
    return final


def code_words(script, slot, code):
    script.reg(0x90, slot * 32)
    for w in range((len(code) + 63) // 64):
        value = sum(int(code[64 * w + k]) << k for k in range(64) if 64 * w + k < len(code))
        script.reg(0x94, value & M32)
        script.reg(0x98, value >> 32)


def descriptor(script, n, sc):
    base = 0x100 + 32 * n
    script.reg(base, sc.spc | (sc.modulation << 8))
    script.reg(base + 4, sc.chip_rate)
    script.reg(base + 8, sc.if_word)
    script.reg(base + 12, sc.ratio)


def trk_args(sc, desc):
    return [sc.channel | (desc << 8) | (sc.slot << 16), sc.length | (sc.d1 << 16) | (sc.d2 << 24),
            (sc.chip_ref << 18) | sc.frac_ref, sc.doppler, sc.sref,
            sc.tcoh | (sc.bws[0] << 8) | (sc.bws[1] << 16) | (sc.bws[2] << 24)]


def emit_commands_and_retask(rng, gains, mutation=None):
    """Every rejection in check order, then a re-task and a STOP of one channel."""
    script = Script()
    script.lines.append("X")
    first = Scenario("task_a", rng, 0, 127, 9, 2, 1, 4, 22, channel=2)
    second = Scenario("task_b", rng, 1, 255, 5, 1, 1, 2, 20, channel=2, bws=(24, 8, 8))
    first.blocks = 12
    second.slot = (first.slot + 1) % 200
    second.codes = first.codes
    second.start_block = 12
    second.sref = (BLOCK * 12 - 700) & M32
    second.gen_base = 2
    script.reg(0x10, 0x2)
    descriptor(script, 0, first)
    descriptor(script, 1, second)
    # rate = chip rate word + (Doppler >>> 1) on descriptors 2 and 3
    script.reg(0x140, 4)
    script.reg(0x144, 1 << 30)
    script.reg(0x14C, 1 << 31)
    script.reg(0x160, 2)
    script.reg(0x164, (1 << 31) - 1)
    script.reg(0x16C, 1 << 31)
    code_words(script, first.slot, first.code)
    code_words(script, second.slot, second.code)

    base = [1, 1000 | (1 << 16) | (2 << 24), 0, 0, 0, 1]
    def variant(word, value):
        args = list(base)
        args[word] = value
        return args
    cases = [
        (OP_TRK, variant(0, 9), 9, ACK_BAD_CHANNEL),
        (OP_TRK, variant(0, 1 | (7 << 8)), 1, ACK_BAD_DESCRIPTOR),
        (OP_TRK, variant(0, 1 | (1 << 11)), 1, ACK_TAG_NOT_FOUND),
        (OP_TRK, variant(1, (1 << 16) | (2 << 24)), 1, ACK_BAD_CODE),
        (OP_TRK, variant(2, 1000 << 18), 1, ACK_BAD_CODE),
        (OP_TRK, [1 | (255 << 16), 2100 | (1 << 16) | (2 << 24), 0, 0, 0, 1], 1, ACK_BAD_CODE),
        (OP_TRK, variant(1, 1000 | (3 << 16) | (2 << 24)), 1, ACK_BAD_SPACING),
        (OP_TRK, variant(5, 0), 1, ACK_BAD_TCOH),
        (OP_TRK, [1, 16383 | (1 << 16) | (2 << 24), 0, 0, 0, 255], 1, ACK_BAD_TCOH),
        (OP_TRK, [1, 1023 | (1 << 16) | (2 << 24), 0, 0, 0, 220 | (255 << 16)], 1,
         ACK_BAD_BANDWIDTH),
        (OP_TRK, [1 | (2 << 8), 1000, 0, 1 << 31, 0, 1], 1, ACK_BAD_RATE),
        (OP_TRK, [1 | (2 << 8), 232, 0, 0, 0, 1], 1, ACK_BAD_RATE),
        (OP_TRK, [1 | (2 << 8), 256, 0, 2, 0, 1], 1, ACK_BAD_RATE),
        (OP_TRK, [1 | (2 << 8), 256, 0, 1, 1_000_000, 1], 1, ACK_BAD_REF_TIME),
        (OP_TRK, [1 | (3 << 8), 1000, 0, 2, 0, 1], 1, ACK_BAD_RATE),
        (OP_TRK, [1 | (3 << 8), 1000, 0, 1, 1_000_000, 1], 1, ACK_BAD_REF_TIME),
        (OP_TRK, variant(4, 1_000_000), 1, ACK_BAD_REF_TIME),
        (OP_RECFG, base, 1, ACK_BAD_STATE),
        (OP_STOP, base, 1, ACK_BAD_STATE),
        (OP_SYNC, base, 1, ACK_BAD_STATE),
        (OP_ABORT, [0] * 6, 0, ACK_OK),
        (OP_LATCH, [0xFF, 0, 0, 0, 0, 0], 0, ACK_OK),
        (0x00, [0] * 6, 0, ACK_BAD_OPCODE),
    ]
    cmd_id = 0
    for opcode, args, channel, status in cases:
        script.push(cmd_id, opcode, args)
        if mutation == "reject_status" and status == ACK_BAD_TCOH:
            status = ACK_BAD_BANDWIDTH
        script.record(ack(channel if channel is not None else args[0] & 63, 0, 0, cmd_id, opcode,
                          status))
        cmd_id += 1

    # task A from block 2, with rejected RECFGs while it runs
    script.push(cmd_id, OP_TRK, trk_args(first, 0))
    script.record(ack(2, 1, 0, cmd_id, OP_TRK, ACK_OK, first.start_block))
    cmd_id += 1
    recfg_cases = [
        ([2, (5 << 16) | (4 << 24), 0, 0, 0, 1], ACK_BAD_SPACING),
        ([2, 0, 0, 0, 0, 0], ACK_BAD_TCOH),
        ([2 | (1 << 8), 0, 0, 0, 0, 1], ACK_NOT_WIPED),
    ]
    for args, status in recfg_cases:
        script.push(cmd_id, OP_RECFG, args)
        script.record(ack(2, 1, 0, cmd_id, OP_RECFG, status))
        cmd_id += 1

    records_a = reference(first, gains)
    records_b = reference(second, gains)
    stop_after = 20
    for b in range(22):
        t0 = b * BLOCK
        codes = "".join("%02x" % c for c in first.codes[t0:t0 + BLOCK])
        script.lines.append("S %d %s -1" % (t0, codes))
        now = t0 + BLOCK
        if b == 10:
            script.push(cmd_id, OP_TRK, trk_args(second, 1))
            script.record(ack(2, 2, now, cmd_id, OP_TRK, ACK_OK, second.start_block))
            cmd_id += 1
        if b == stop_after:
            script.push(cmd_id, OP_STOP, [2, 0, 0, 0, 0, 0])
            script.record(ack(2, 3, now, cmd_id, OP_STOP, ACK_OK))
            script.push(cmd_id + 1, OP_RECFG, [2, 0, 0, 0, 0, 1])
            script.record(ack(2, 3, now, cmd_id + 1, OP_RECFG, ACK_BAD_STATE))
            cmd_id += 2
        for rec in records_a.get(b - 1, []) + records_b.get(b - 1, []):
            script.record(rec)
        if mutation == "dump_after_stop" and b == 21:
            late = [r for r in records_b.get(19, []) if get(r, 0, 8) == REC_DUMP]
            script.record(put(late[-1], 64, 48, get(late[-1], 64, 48) + 2 * BLOCK))

    final = []
    for line in script.lines:
        if isinstance(line, tuple):
            final.append("R %0128x" % put(line[1], 32, 32, script.seq))
            script.seq += 1
        else:
            final.append(line)
    final.append("F")
    return final


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--gains", default="dv/unit/loops/loop_gain_table.csv")
    args = parser.parse_args()
    check_tables()
    gains = load_gains(args.gains)
    spec_example(gains)
    rng = np.random.default_rng(2024)

    scenarios = [
        Scenario("bpsk_short_code", rng, 0, 127, 9, 3, 2, 5, 24,
                 recfg=(12, 1, 7, 2, (40, 0, 8)), latch_after=8),
        Scenario("boc11_1023", rng, 1, 1023, 4, 1, 1, 3, 28, latch_after=10),
        Scenario("tmboc_341", rng, 2, 341, 4, 2, 0, 31, 20, recfg=(9, 0, 4, 1, (120, 80, 40)),
                 latch_after=14),
        Scenario("bpsk_loop_words", rng, 0, 255, 5, 2, 3, 6, 30, bws=(200, 100, 30),
                 update_records=False, gap_block=11),
        Scenario("epoch_on_block_start", rng, 1, 256, 4, 3, 1, 2, 26,
                 recfg=(9, 1, 3, 2, (64, 0, 16)), latch_after=12, gap_block=7, block_aligned=True),
    ]
    # A code rate word just below 2^31 moves the code by 511.5 chips less 1,023 LSBs across a
    # block. Block 6 starts 511.25 chips before the code end, so its epoch is on sample 1,023
    # (7,167), where the RECFG taken after block 5 swaps.
    last = Scenario("epoch_on_last_sample", np.random.default_rng(1023), 0, 1023, 2, 1, 1, 4, 12,
                    recfg=(5, 3, 9, 2, (0, 0, 0)), bws=(0, 0, 0))
    last.chip_rate, last.doppler, last.ratio = 0x7FFF_FFFF, 0, 0
    last.sref, last.chip_ref, last.frac_ref = 0, 508, 0x30000
    swaps = [get(rec, 64, 48) for recs in reference(last, gains).values() for rec in recs
             if get(rec, 0, 8) == REC_SWAP]
    if swaps != [7167]:
        raise SystemExit("epoch_on_last_sample: swaps at %s, 7167 expected" % swaps)
    scenarios.append(last)
    lines = ["E"]
    for sc in scenarios:
        lines += emit(sc, gains)
        lines.append("T %s clean" % sc.name)
    state = rng.bit_generator.state
    lines += emit_commands_and_retask(rng, gains)
    lines.append("T commands_retask_stop clean")
    for fault in ["reject_status", "dump_after_stop"]:
        rng.bit_generator.state = state
        lines += emit_commands_and_retask(rng, gains, fault)
        lines.append("T fault_%s fault" % fault)
    faults = ["prompt_i", "drop_dump", "duplicate_dump", "dump_generation", "dump_flags",
              "carrier_word", "swap_version", "swap_late", "latch_phase", "update_block",
              "ack_status", "sequence", "update_pll"]
    for fault in faults:
        lines += emit(scenarios[0], gains, fault)
        lines.append("T fault_%s fault" % fault)
    for loss in ["write_error", "ring_drop"]:
        lines += emit(scenarios[0], gains, loss)
        lines.append("T lost_%s clean" % loss)
    lines += emit(scenarios[0], gains, "overflow_short")
    lines.append("T fault_overflow_short fault")

    # code rate words at the top of the range, 255 below 2^31 - 1
    rng = np.random.default_rng(2031)
    top = Scenario("bpsk_rate_top", rng, 0, 1023, 2, 1, 1, 2, 40, bws=(0, 0, 255))
    aided = Scenario("bpsk_rate_top_aided", rng, 0, 1023, 2, 1, 0, 1, 40, bws=(255, 40, 252))
    top.reach = ["word"]
    aided.reach = ["aiding", "word", "released"]
    aided.ratio = 0xC000_0000
    for sc in (top, aided):
        sc.chip_rate = 0x7FFF_FF00
        sc.doppler = 0
        lines += emit(sc, gains)
        lines.append("T %s clean" % sc.name)
    lines += emit(top, gains, "rate_wrap")
    lines.append("T fault_rate_wrap fault")
    with open(args.out, "w") as f:
        f.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
