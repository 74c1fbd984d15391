#!/usr/bin/env python3
"""Search unit reference: writes the stimulus for the testbench and checks its log.

gen <dir> <lanes>: writes codes.hex, snapshots.hex, steps.txt and expected.txt.
gen-targets <dir> <lanes>: the same for the search that the targets are measured on.
check <dir>: compares the testbench log with expected.txt.
targets <dir> <lanes>: check, then lane utilization and cycles against the pass formula.
"""
import sys
import numpy as np

MASK32 = (1 << 32) - 1
LOOKUP = 9  # testbench step that reads the handoff of all four peaks of a tag
GAP = 10  # testbench step with a sample gap while the search is idle
RESET = 11  # testbench step with a core reset while the search is idle
COS = [16, 15, 14, 12, 10, 8, 5, 2, -2, -5, -8, -10, -12, -14, -15, -16,
       -16, -15, -14, -12, -10, -8, -5, -2, 2, 5, 8, 10, 12, 14, 15, 16]
SIN = [COS[(i - 8) % 32] for i in range(32)]
ACK = dict(OK=0x00, BAD_DESCRIPTOR=0x12, BAD_CODE=0x13, BAD_TCOH=0x14, BAD_STATE=0x18,
           BUSY=0x1b, BAD_RATE=0x1d, ABORTED=0x1e, CAPTURE_ERROR=0x1f, BAD_SEARCH=0x21)
CHECK_STATUSES = ('BAD_DESCRIPTOR', 'BAD_CODE', 'BAD_TCOH', 'BAD_SEARCH', 'BAD_RATE')
# Clocks from the handshake of a command to its decision (the queue write of an accepted ACQ
# or the acknowledgment of the check). An ACQ is decided in the clock after the last of its 13
# products, and an ABORT passes two stages.
ACQ_CHECK_CLOCKS = 14
ABORT_CHECK_CLOCKS = 2


def signed32(x):
    x &= MASK32
    return x - (1 << 32) if x >> 31 else x


def bitlen(x):
    return int(x).bit_length()


class Acq:
    def __init__(self, **kw):
        self.tag = kw.get('tag', 1)
        self.spc_in = kw.get('spc_in', 8)
        self.modulation = kw.get('modulation', 0)
        self.ratio = kw.get('ratio', 0x00342C2D)
        self.subcarrier = kw.get('subcarrier', 0)
        self.slot = kw.get('slot', 0)
        self.spc_log = kw.get('spc_log', 0)
        self.fold_log = kw.get('fold_log', 0)
        self.length = kw.get('length', 1023)
        self.nnc = kw.get('nnc', 1)
        self.tcoh = kw.get('tcoh', 1)
        self.first = kw.get('first', 0) & MASK32
        self.step = kw.get('step', 0) & MASK32
        self.bins = kw.get('bins', 1)
        self.sideband = kw.get('sideband', 0)
        self.reuse = kw.get('reuse', 0)
        self.window = kw.get('window', 0)
        self.wstart = kw.get('wstart', 0)
        self.wlen = kw.get('wlen', 0)

    def args(self):
        a0 = self.tag | (0 << 16) | (self.slot << 20) | (self.spc_log << 28) | (self.fold_log << 30)
        a1 = self.length | (self.nnc << 16) | (self.tcoh << 24)
        a4 = self.bins | (self.sideband << 8) | (self.reuse << 9) | (self.window << 10)
        a5 = self.wstart | (self.wlen << 16)
        return [a0, a1, self.first, self.step, a4, a5]

    def desc(self):
        return (self.spc_in, self.modulation, self.ratio, self.subcarrier)

    # Derived values of the Commands table
    def derived(self, lanes):
        s = 1 << self.spc_log
        fold = 1 << self.fold_log
        d = self.spc_in >> self.spc_log
        t = self.tcoh * self.length * s
        n = t * self.nnc
        pf = self.length * s // fold
        p0 = self.wstart * s if self.window else 0
        npn = self.wlen * s if self.window else pf
        return s, fold, d, t, n, pf, p0, npn

    def doppler(self, b):
        """Doppler word of bin b, exact, without wrapping."""
        return signed32(self.first) + b * signed32(self.step)

    def rate(self, dop):
        """Replica rate R = 2^32 / s + D x ((dop x ratio) >>> 32) of the Replica section, exact."""
        s = 1 << self.spc_log
        return (1 << 32) // s + (self.spc_in // s) * ((dop * self.ratio) >> 32)

    def check(self, lanes, queue_full=False):
        s = 1 << self.spc_log
        if self.spc_log == 3 or self.fold_log == 3:
            return 'BAD_SEARCH'
        if self.spc_in == 0 or self.spc_in % s:
            return 'BAD_DESCRIPTOR'
        if self.length == 0 or self.slot * 2048 + self.length > 524288:
            return 'BAD_CODE'
        fold = 1 << self.fold_log if self.fold_log < 3 else 8
        if (self.length % fold or self.bins == 0 or self.nnc == 0
                or (self.sideband and self.spc_log != 2)
                or (self.window and (self.wstart >= self.length or self.wlen == 0
                                     or self.wlen * fold > self.length))):
            return 'BAD_SEARCH'
        t = self.tcoh * self.length * s
        if self.tcoh == 0 or t < lanes + 64:
            return 'BAD_TCOH'
        if t * self.nnc > 262144:
            return 'BAD_SEARCH'
        for b in range(self.bins):
            dop = self.doppler(b)
            if not -(1 << 31) <= dop < 1 << 31 or not 0 <= self.rate(dop) < 1 << 33:
                return 'BAD_RATE'
        if queue_full:
            return 'BUSY'
        return 'OK'


def main_start_frac(spc_log):
    """Fraction of the main-pass stream start, half a snapshot sample."""
    return (1 << 31) >> spc_log


def levels(code):
    i = (1 if not (code >> 1) & 1 else -1) * (3 if code & 1 else 1)
    q = (1 if not (code >> 3) & 1 else -1) * (3 if (code >> 2) & 1 else 1)
    return i, q


def search(acq, code_bits, snap_codes, lanes, trace=None):
    """Main passes and the peak list as the Search section defines them. The cell values of
    the main passes are appended to trace when it is given."""
    s, fold, d, t, n, pf, p0, npn = acq.derived(lanes)
    width = lanes // 2 if acq.sideband else lanes
    groups = -(-npn // width)
    k_shift = max(0, bitlen(t) // 2 - 1)
    boc = acq.modulation != 0 and not acq.sideband
    sv = np.array([levels(c) for c in snap_codes[:n]], dtype=np.int64)
    samp_i, samp_q = sv[:, 0], sv[:, 1]
    fsc = (d * signed32(acq.subcarrier)) & MASK32
    fold_chips = acq.length // fold
    noise = 0
    cells = 0
    peaks = []  # [bin, phase, value, chip, frac, lane index]

    def wipe(carrier):
        idx = ((np.arange(n, dtype=np.int64) * carrier) & MASK32) >> 27
        c = np.array(COS)[idx]
        si = np.array(SIN)[idx]
        return samp_i * c + samp_q * si, samp_q * c - samp_i * si

    def lane_sums(rep, wi, wq, count):
        # rep has count + n entries; lane l sees rep[l:l+n]
        win = np.lib.stride_tricks.sliding_window_view(rep, n)[:count]
        out = np.zeros(count, dtype=np.int64)
        for interval in range(acq.nnc):
            sl = slice(interval * t, (interval + 1) * t)
            ci = win[:, sl] @ wi[sl]
            cq = win[:, sl] @ wq[sl]
            a = np.clip(ci >> k_shift, -32768, 32767)
            b = np.clip(cq >> k_shift, -32768, 32767)
            out = np.minimum(out + ((a * a + b * b) >> 7), MASK32)
        return out

    for b in range(acq.bins):
        dop = (acq.first + b * acq.step) & MASK32
        carrier = (d * signed32(dop)) & MASK32
        cd = (signed32(dop) * acq.ratio) >> 32
        rate = (1 << (32 - acq.spc_log)) + d * signed32(cd & MASK32)
        total = groups * width + n
        chip, frac = (p0 % pf) // s, main_start_frac(acq.spc_log)
        rep = np.zeros(total, dtype=np.int64)
        phis = []
        for j in range(total):
            v = 0
            for m in range(fold):
                cm = (chip + m * fold_chips) % acq.length
                v += -1 if code_bits[cm] else 1
            if boc and (frac >> 31):
                v = -v
            rep[j] = v
            if j < groups * width:
                phis.append((chip, frac))
            acc = frac + rate
            frac = acc & MASK32
            chip = chip + (acc >> 32)
            while chip >= acq.length:
                chip -= acq.length
        if acq.sideband:
            wl = wipe((carrier + fsc) & MASK32)
            wh = wipe((carrier - fsc) & MASK32)
            vals = np.minimum(lane_sums(rep, *wl, groups * width) +
                              lane_sums(rep, *wh, groups * width), MASK32)
        else:
            vals = lane_sums(rep, *wipe(carrier), groups * width)
        phase = p0 % pf
        for g in range(groups):
            count = min(width, npn - g * width)
            block = [int(v) for v in vals[g * width:g * width + count]]
            for l in range(count):
                idx = g * width + l
                v = block[l]
                if trace is not None:
                    trace.append(v)
                noise = min(noise + v, (1 << 40) - 1)
                cells += 1
                left = l == 0 or v > block[l - 1]
                right = l == count - 1 or v >= block[l + 1]
                ph = (phase + idx) % pf
                if left and right:
                    update(peaks, [b, ph, v, phis[idx][0], phis[idx][1], phase + idx], s, pf)
    order = sorted(range(len(peaks)), key=lambda i: (-peaks[i][2], i))
    peaks = [peaks[i] for i in order]
    post = post_passes(acq, code_bits, samp_i, samp_q, peaks, lanes, lane_sums)
    return peaks, noise, cells, acq.bins * groups + post


def bin_words(acq, b):
    """Doppler word, carrier word and replica rate of bin b."""
    d = acq.spc_in >> acq.spc_log
    dop = (acq.first + b * acq.step) & MASK32
    cd = (signed32(dop) * acq.ratio) >> 32
    return dop, (d * signed32(dop)) & MASK32, (1 << (32 - acq.spc_log)) + d * signed32(cd & MASK32)


def stream(acq, code_bits, chip, frac, rate, count):
    """Unfolded replica (sub-stream 0) from a start phase."""
    boc = acq.modulation != 0
    out = np.zeros(count, dtype=np.int64)
    for j in range(count):
        v = -1 if code_bits[chip] else 1
        out[j] = -v if boc and (frac >> 31) else v
        acc = frac + rate
        frac = acc & MASK32
        chip = (chip + (acc >> 32)) % acq.length
    return out


def back(acq, chip, frac, steps, rate):
    """Phase moved back by steps samples at rate, modulo len."""
    total = (chip << 32) + frac - steps * rate
    total %= acq.length << 32
    return total >> 32, total & MASK32


def post_passes(acq, code_bits, samp_i, samp_q, peaks, lanes, lane_sums):
    """Unfolding and refinement as the Post-passes section defines them; returns the pass count
    and appends resolved phase, offset, refined lane phase and code refinement to every peak."""
    s = 1 << acq.spc_log
    fold = 1 << acq.fold_log
    d = acq.spc_in >> acq.spc_log
    n = len(samp_i)
    pf = acq.length * s // fold
    cos = np.array(COS)
    sin = np.array(SIN)

    def wiped(carrier):
        idx = ((np.arange(n, dtype=np.int64) * carrier) & MASK32) >> 27
        return samp_i * cos[idx] + samp_q * sin[idx], samp_q * cos[idx] - samp_i * sin[idx]

    passes = 0
    resolved = []
    lane_index = [peak.pop() for peak in peaks]
    for (b, ph, v, chip, frac), u in zip(peaks, lane_index):
        dop, carrier, rate = bin_words(acq, b)
        if fold == 1:
            resolved.append((ph, chip, frac))
            continue
        passes += 1
        width = lanes // fold
        wi, wq = wiped(carrier)
        best = None
        for m in range(fold):
            c0, f0 = back(acq, (chip + m * acq.length // fold) % acq.length, frac, width // 2, rate)
            rep = stream(acq, code_bits, c0, f0, rate, width + n)
            vals = lane_sums(rep, wi, wq, width)
            for e in range(width):
                if best is None or vals[e] > best[0]:
                    ce, fe = back(acq, c0, f0, -e, rate)
                    best = (int(vals[e]), (u + m * pf - width // 2 + e) % (acq.length * s), ce, fe)
        resolved.append(best[1:])
    if peaks:
        passes += 1
    width = lanes // 16
    for i, peak in enumerate(peaks):
        b = peak[0]
        dop, carrier, rate = bin_words(acq, b)
        phase, chip, frac = resolved[i]
        c0, f0 = back(acq, chip, frac, width // 2, rate)
        rep = stream(acq, code_bits, c0, f0, rate, width + n)
        best = None
        for q, o in enumerate((-3, -1, 1, 3)):
            shift = (o * signed32(acq.step)) >> 3
            vals = lane_sums(rep, *wiped((carrier + d * shift) & MASK32), width)
            top = int(vals.max())
            if best is None or top > best[0]:
                best = (top, o, [int(v) for v in vals[width // 2 - 1:width // 2 + 2]])
        rho = code_refinement(acq, *best[2])
        total = ((chip << 32) + frac + ((rho * rate) >> 3)) % (acq.length << 32)
        peak.extend([phase, best[1], total >> 32, total & MASK32, rho])
    return passes


REFINEMENT_CONSTANTS = {0: (1, 14, 53), 1: (22, 73, 135)}


def code_refinement(acq, left, centre, right):
    """Code refinement in eighths of a lane from the winning group's three centre cells."""
    if acq.modulation != 0 or acq.spc_log not in REFINEMENT_CONSTANTS or left == right:
        return 0
    low = min(left, right)
    x, y = max(left, right) - low, centre - low
    n = sum(1 for k in REFINEMENT_CONSTANTS[acq.spc_log] if 256 * x > k * y)
    return n if right > left else -n


def update(peaks, cand, s, pf):
    b, ph, v = cand[0], cand[1], cand[2]
    for i, h in enumerate(peaks):
        dist = abs(ph - h[1])
        if abs(b - h[0]) <= 1 and (dist <= s or dist >= pf - s):
            if v > h[2]:
                peaks[i] = cand
            return
    if len(peaks) < 4:
        peaks.append(cand)
        return
    small = 0
    for i in range(1, 4):
        if peaks[i][2] <= peaks[small][2]:
            small = i
    if v > peaks[small][2]:
        peaks[small] = cand


def near_at_pass_end(values, s, pf, p0):
    """True when the last cell and the cell two before it are local maxima, the earlier one
    enters the list and the last one must be dropped as near it, while against the list from
    before that update the last one would have been taken."""
    count = len(values)
    if count < 4 or values[-1] > values[-3]:
        return False
    maxima = [i for i in range(count)
              if (i == 0 or values[i] > values[i - 1])
              and (i == count - 1 or values[i] >= values[i + 1])]
    if count - 1 not in maxima or count - 3 not in maxima:
        return False
    peaks = []
    for i in maxima[:-2]:
        update(peaks, [0, (p0 + i) % pf, values[i]], s, pf)
    earlier = [0, (p0 + count - 3) % pf, values[-3]]
    last = [0, (p0 + count - 1) % pf, values[-1]]
    before = [list(p) for p in peaks]
    update(peaks, earlier, s, pf)
    if earlier not in peaks:
        return False
    alone = [list(p) for p in before]
    update(alone, last, s, pf)
    return last in alone


CHIP_RATE_WORD = 0x08000000  # the testbench descriptor's chip rate word

# First clock after a core reset: sequencer idle, queue empty, command ready, then no valid
# snapshot, no preloaded replica, no post-pass, no replay, no unload, no acknowledgment and no
# record
RESET_STATE = '1 1 1 0 0 0 0 0 0 0'


def handoff(acq, peak):
    """Code phase at S0 and Doppler word of one peak, per the Result table and handoff section."""
    d = acq.spc_in >> acq.spc_log
    dop_b = (acq.first + peak[0] * acq.step) & MASK32
    dop = (dop_b + ((peak[6] * signed32(acq.step)) >> 3)) & MASK32
    chip, frac = peak[7], peak[8]
    rate_in = signed32(CHIP_RATE_WORD + ((signed32(dop) * acq.ratio) >> 32))
    total = ((chip << 32) + frac - ((rate_in * (d - 1)) >> 1)) % (acq.length << 32)
    return total >> 32, total & MASK32, dop


class ResultTable:
    """The last four results without the truncated flag, found by tag, per the Result table and
    handoff section. An entry is the tag, the ACQ, its valid peaks and S0."""
    DEPTH = 4

    def __init__(self):
        self.entries = []

    def enter(self, acq, peaks, s0):
        self.entries.append((acq.tag, acq, peaks, s0))
        del self.entries[:-self.DEPTH]

    def clear(self):
        self.entries = []

    def newest(self, tag):
        for entry in reversed(self.entries):
            if entry[0] == tag:
                return entry
        return None

    def lookup(self, tag, peak):
        """Answer fields as the testbench logs them, or None for not found. The newest entry of
        the tag decides, and its peak must be valid."""
        entry = self.newest(tag)
        if entry is None or peak >= len(entry[2]):
            return None
        acq, s0 = entry[1], entry[3]
        chip, frac, dop = handoff(acq, entry[2][peak])
        return [s0, acq.slot, acq.length, 0, chip, frac, dop]


def value_field(v):
    e = max(0, bitlen(v) - 11)
    return (e << 11) | (v >> e)


def record_words(peaks, noise, cells, passes, tag):
    words = []
    for i in range(4):
        if i < len(peaks):
            b, ph, v, resolved, offset, rho = (peaks[i][0], peaks[i][1], peaks[i][2],
                                               peaks[i][5], peaks[i][6], peaks[i][9])
            words.append((value_field(v) << 48) | ((rho & 7) << 45) | (1 << 44) |
                         ((offset & 15) << 40) | (b << 32) | (ph << 16) | resolved)
        else:
            words.append(0)
    words.append((cells << 40) | noise)
    words.append((passes << 16) | tag)  # cycle count bits are checked separately
    return words


def make_signal(rng, code_bits, acq, n, true_phase, doppler_cycles, cn0_amp):
    s = 1 << acq.spc_log
    k = np.arange(n)
    chip = ((k + true_phase) // s) % acq.length
    sig = 1 - 2 * np.array(code_bits)[chip]
    if acq.modulation != 0:
        sub = ((k + true_phase) % s) >= s // 2
        sig = sig * np.where(sub, -1, 1)
    ph = 2 * np.pi * doppler_cycles * k
    x = cn0_amp * sig * np.cos(ph) + rng.normal(0, 1, n)
    y = cn0_amp * sig * np.sin(ph) + rng.normal(0, 1, n)

    def code(v):
        return (1 if v < 0 else 0) << 1 | (1 if abs(v) >= 1.0 else 0)
    return [code(a) | (code(b) << 2) for a, b in zip(x, y)]


def gen(out, lanes):
    rng = np.random.default_rng(11)
    steps = []
    expected = []
    code_words = {}
    snaps = []
    snaps_codes = []

    def load_code(slot, length):
        bits = [int(v) for v in rng.integers(0, 2, length)]
        for w in range(-(-length // 64)):
            word = 0
            for j in range(64):
                if w * 64 + j < length and bits[w * 64 + j]:
                    word |= 1 << j
            code_words[slot * 32 + w] = word
        return bits

    def snapshot(codes):
        snaps_codes.append(codes)
        words = []
        for w in range(-(-len(codes) // 16)):
            word = 0
            for j in range(16):
                if w * 16 + j < len(codes):
                    word |= codes[w * 16 + j] << (4 * j)
            words.append(word)
        snaps.append(words)
        return len(snaps) - 1

    table = ResultTable()
    snapshot_s0 = [None]

    def acq_step(name, acq, snap=-1, expect='OK', record=None, event='none', delay=0,
                 result=None, steady=False):
        # Every case is held against the checks of the Commands table. The statuses that only
        # a running search gives come from ACQs that pass them.
        verdict = acq.check(lanes)
        assert verdict == (expect if expect in CHECK_STATUSES else 'OK'), (name, verdict)
        steps.append(f"{name} 1 {' '.join(f'{a:08x}' for a in acq.args())} "
                     f"{acq.spc_in} {acq.modulation} {acq.ratio:08x} {acq.subcarrier:08x} "
                     f"{snap} {event} {delay}")
        if expect is None:
            expected.append(f"noack {name}")
        else:
            expected.append(f"ack {name} {ACK[expect]:02x}")
        expected.append(f"check {name} {ACQ_CHECK_CLOCKS}")
        if event == 'abort':
            expected.append(f"check {name}_abort {ABORT_CHECK_CLOCKS}")
        if event == 'reset':
            expected.append(f"idle {name} {RESET_STATE}")
        # The testbench's snapshot writer gives a capture the start 1,024 (7 + tag)
        if expect == 'OK' and not acq.reuse:
            snapshot_s0[0] = 1024 * (7 + acq.tag)
        if result is not None:
            record = record_words(*result, acq.tag)
            table.enter(acq, result[0], snapshot_s0[0])
        if record is not None:
            expected.append(f"rec {name} " + ' '.join(f'{w:016x}' for w in record))
        if event in ('gap', 'reset'):
            table.clear()
        if event == 'late':
            expected.append(f"waits {name} 1")
        if steady:
            expected.append(f"steady {name}")

    def lookup_step(name, tag, acq=None, peaks=None, s0=None):
        # The optional result is the one the case means to find, held against the table model
        steps.append(f"{name} {LOOKUP} {tag:08x} 0 0 0 0 0 0 0 0 0 -1 none 0")
        if acq is not None:
            entry = table.newest(tag)
            assert entry is not None and entry[1] is acq and entry[2] == peaks, name
            assert s0 is None or entry[3] == s0, name
        for i in range(4):
            answer = table.lookup(tag, i)
            if answer is None:
                expected.append(f"look {name} {i} 0")
            else:
                expected.append(f"look {name} {i} 1 " + ' '.join(f'{v:x}' for v in answer))

    def gap_step(name):
        steps.append(f"{name} {GAP} 0 0 0 0 0 0 0 0 0 0 -1 none 0")
        table.clear()

    def reset_step(name):
        steps.append(f"{name} {RESET} 0 0 0 0 0 0 0 0 0 0 -1 none 0")
        expected.append(f"idle {name} {RESET_STATE}")
        table.clear()

    # 1,023-chip BPSK, fold 1, three bins
    bits_a = load_code(0, 1023)
    acq = Acq(tag=0x101, slot=0, length=1023, spc_in=8, spc_log=0, tcoh=1, nnc=2,
              first=-0x4000, step=0x4000, bins=3)
    s_, fold, d, t, n, pf, p0, npn = acq.derived(lanes)
    codes = make_signal(rng, bits_a, acq, n, 700, 0.0, 0.6)
    idx = snapshot(codes)
    peaks, noise, cells, passes = search(acq, bits_a, codes, lanes)
    acq_step('bpsk_fold1', acq, idx, 'OK', result=(peaks, noise, cells, passes),
             event='clock')
    # Every pass replays the N snapshot samples through the lane array
    expected.append(f'clock bpsk_fold1 {passes * n}')
    lookup_step('look_bpsk_fold1', acq.tag, acq, peaks)
    bpsk_snapshot = idx

    # 4,092-chip BOC, fold 4 and fold 2, true phase in different quarters
    bits_b = load_code(2, 4092)
    for tag, fold_log, phase in ((0x202, 2, 3000), (0x203, 1, 1100)):
        acq = Acq(tag=tag, slot=2, length=4092, spc_in=8, spc_log=0, fold_log=fold_log,
                  modulation=1, tcoh=1, nnc=1, first=0, step=0x2000, bins=1, window=1,
                  wstart=phase // (1 << fold_log) % (4092 >> fold_log) // 64 * 64, wlen=128)
        s_, fold, d, t, n, pf, p0, npn = acq.derived(lanes)
        codes = make_signal(rng, bits_b, acq, n, phase, 0.0, 0.8)
        idx = snapshot(codes)
        peaks, noise, cells, passes = search(acq, bits_b, codes, lanes)
        acq_step(f'boc_fold{1 << fold_log}', acq, idx, 'OK',
                 result=(peaks, noise, cells, passes))
        lookup_step(f'look_boc_fold{1 << fold_log}', acq.tag, acq, peaks)

    # Fold 2 and 4 with the true phase in each quarter or half of the code, window on the folded peak
    for fold_log in (1, 2):
        fold = 1 << fold_log
        for part in range(fold):
            phase = part * (4092 // fold) + 137 + 211 * part
            acq = Acq(tag=0x210 + 16 * fold_log + part, slot=2, length=4092, spc_in=8,
                      spc_log=0, fold_log=fold_log, modulation=0, tcoh=1, nnc=1, first=0,
                      step=0x2000, bins=1, window=1,
                      wstart=phase % (4092 // fold) - 24, wlen=48)
            s_, fold_, d, t, n, pf, p0, npn = acq.derived(lanes)
            codes = make_signal(rng, bits_b, acq, n, phase, 0.0, 0.5)
            idx = snapshot(codes)
            peaks, noise, cells, passes = search(acq, bits_b, codes, lanes)
            acq_step(f'fold{fold}_part{part}', acq, idx, 'OK',
                     result=(peaks, noise, cells, passes))

    # A signal half a bin from the nearest bins
    step = 0x80000
    acq = Acq(tag=0x240, slot=0, length=1023, spc_in=8, tcoh=1, nnc=2, first=-2 * step,
              step=step, bins=4, window=1, wstart=380, wlen=100)
    s_, fold, d, t, n, pf, p0, npn = acq.derived(lanes)
    codes = make_signal(rng, bits_a, acq, n, 420, d * (step // 2) / 2 ** 32, 0.6)
    idx = snapshot(codes)
    peaks, noise, cells, passes = search(acq, bits_a, codes, lanes)
    acq_step('bin_edge', acq, idx, 'OK', result=(peaks, noise, cells, passes))
    lookup_step('look_bin_edge', acq.tag, acq, peaks)

    # Signals between the refinement offsets of their bin, about a bin step of 1 / T apart:
    # +0.35 of a step at fold 1, +0.12 at fold 2 and spc 2, -0.1 at fold 4
    for name, tag, bits, length, slot, spc_log, fold_log, step, where, phase in (
            ('refine_high', 0x250, bits_a, 1023, 0, 0, 0, 0x80000, 0.35, 300),
            ('refine_low', 0x251, bits_b, 4092, 2, 1, 1, 0x20000, 0.12, 5000),
            ('refine_neg', 0x252, bits_b, 4092, 2, 0, 2, 0x20000, -0.1, 2500)):
        s_ = 1 << spc_log
        pf_ = length * s_ >> fold_log
        acq = Acq(tag=tag, slot=slot, length=length, spc_in=8, spc_log=spc_log,
                  fold_log=fold_log, tcoh=1, nnc=1, first=-step, step=step, bins=3, window=1,
                  wstart=(phase % pf_) // s_ - 12, wlen=24)
        s_, fold, d, t, n, pf, p0, npn = acq.derived(lanes)
        codes = make_signal(rng, bits, acq, n, phase, d * where * step / 2 ** 32, 0.6)
        idx = snapshot(codes)
        peaks, noise, cells, passes = search(acq, bits, codes, lanes)
        acq_step(name, acq, idx, 'OK', result=(peaks, noise, cells, passes))
        lookup_step(f'look_{name}', acq.tag, acq, peaks)

    # Peaks next to chip 0 and next to len, so the unfolding chains, the resolved phase and the
    # handoff phase wrap, and windows so short that fewer than four peaks are held
    for name, tag, fold_log, spc_log, phase, wstart, wlen, bins, step in (
            ('wrap_low', 0x260, 1, 0, 0, 0, 24, 1, 0x20000),
            ('wrap_high', 0x261, 2, 1, 2 * 4092 - 5, 1012, 11, 1, 0x20000),
            ('one_peak', 0x262, 2, 0, 1500, 1500 % 1023, 1, 1, 0x20000),
            ('three_peaks', 0x263, 0, 1, 2 * 2000 + 1, 2000, 1, 6, 0x40000),
            ('two_peaks', 0x264, 0, 1, 2 * 2000 + 1, 2000, 1, 5, 0x40000)):
        acq = Acq(tag=tag, slot=2, length=4092, spc_in=8, spc_log=spc_log, fold_log=fold_log,
                  tcoh=1, nnc=1, first=-step * (bins // 2), step=step, bins=bins, window=1,
                  wstart=wstart, wlen=wlen)
        s_, fold, d, t, n, pf, p0, npn = acq.derived(lanes)
        codes = make_signal(rng, bits_b, acq, n, phase, 0.0, 0.6)
        idx = snapshot(codes)
        peaks, noise, cells, passes = search(acq, bits_b, codes, lanes)
        acq_step(name, acq, idx, 'OK', result=(peaks, noise, cells, passes))
        lookup_step(f'look_{name}', acq.tag, acq, peaks)

    # Windows from at or above len / L and windows that run on past the folded phase count,
    # so the lane index of a peak is not its folded phase
    for name, tag, fold_log, spc_log, phase, wstart, wlen in (
            ('window_above', 0x265, 2, 0, 2346, 2338, 16),
            ('window_cross', 0x266, 1, 1, 4099, 2040, 16),
            ('window_above_cross', 0x267, 2, 1, 6142, 3063, 12)):
        acq = Acq(tag=tag, slot=2, length=4092, spc_in=8, spc_log=spc_log, fold_log=fold_log,
                  tcoh=1, nnc=1, first=0, step=0x20000, bins=1, window=1, wstart=wstart,
                  wlen=wlen)
        assert acq.check(lanes) == 'OK', name
        s_, fold, d, t, n, pf, p0, npn = acq.derived(lanes)
        codes = make_signal(rng, bits_b, acq, n, phase, 0.0, 0.6)
        idx = snapshot(codes)
        peaks, noise, cells, passes = search(acq, bits_b, codes, lanes)
        assert peaks and peaks[0][5] == phase, name
        acq_step(name, acq, idx, 'OK', result=(peaks, noise, cells, passes))
        lookup_step(f'look_{name}', acq.tag, acq, peaks)

    # Codes of 3 chips and 1 chip at 63 input samples a chip and a large code Doppler, so the
    # replica often steps two chips in one sample and wraps at once
    for name, tag, slot, length, tcoh in (('short_code', 0x268, 5, 3, 50),
                                          ('one_chip', 0x269, 6, 1, 200)):
        bits_c = load_code(slot, length)
        acq = Acq(tag=tag, slot=slot, length=length, spc_in=63, spc_log=0, tcoh=tcoh, nnc=1,
                  ratio=0xFFFFFFFF, first=0x01000000, step=0x00800000, bins=2)
        s_, fold, d, t, n, pf, p0, npn = acq.derived(lanes)
        codes = make_signal(rng, bits_c, acq, n, 1, 0.0, 0.6)
        idx = snapshot(codes)
        peaks, noise, cells, passes = search(acq, bits_c, codes, lanes)
        acq_step(name, acq, idx, 'OK', result=(peaks, noise, cells, passes))
        lookup_step(f'look_{name}', acq.tag, acq, peaks)

    # Random fold, spc, modulation, window, bins and Doppler on a fixed seed
    pick = np.random.default_rng(31)
    for case in range(6):
        fold_log = int(pick.integers(0, 3))
        spc_log = int(pick.integers(0, 3))
        s_ = 1 << spc_log
        pf_ = 4092 * s_ >> fold_log
        phase = int(pick.integers(0, 4092 * s_))
        wlen = int(pick.integers(4, 40))
        wstart = max(0, (phase % pf_) // s_ - int(pick.integers(0, wlen)))
        step = int(pick.choice([0x10000, 0x20000, 0x40000]))
        bins = int(pick.integers(1, 5))
        acq = Acq(tag=0x270 + case, slot=2, length=4092, spc_in=8, spc_log=spc_log,
                  fold_log=fold_log, modulation=int(pick.integers(0, 2)), tcoh=1,
                  nnc=int(pick.integers(1, 3)), first=-step * (bins // 2), step=step, bins=bins,
                  window=1, wstart=wstart, wlen=min(wlen, 4092 // (1 << fold_log)))
        assert acq.check(lanes) == 'OK', f'random{case}'
        s_, fold, d, t, n, pf, p0, npn = acq.derived(lanes)
        offset = float(pick.uniform(-0.5, 0.5)) * step
        codes = make_signal(rng, bits_b, acq, n, phase, d * offset / 2 ** 32, 0.6)
        idx = snapshot(codes)
        peaks, noise, cells, passes = search(acq, bits_b, codes, lanes)
        acq_step(f'random{case}', acq, idx, 'OK',
                 result=(peaks, noise, cells, passes))
        lookup_step(f'look_random{case}', acq.tag, acq, peaks)

    # Sideband mode with a window, then a reuse of the same snapshot
    acq = Acq(tag=0x301, slot=2, length=4092, spc_in=8, spc_log=2, fold_log=2, modulation=1,
              subcarrier=0x02000000, tcoh=1, nnc=1, first=0x100, step=0x1000, bins=2,
              sideband=1, window=1, wstart=40, wlen=16)
    s_, fold, d, t, n, pf, p0, npn = acq.derived(lanes)
    codes = make_signal(rng, bits_b, acq, n, 200, 0.0, 0.5)
    idx = snapshot(codes)
    peaks, noise, cells, passes = search(acq, bits_b, codes, lanes)
    acq_step('sideband', acq, idx, 'OK', result=(peaks, noise, cells, passes))
    acq2 = Acq(tag=0x302, slot=2, length=4092, spc_in=8, spc_log=2, fold_log=2, modulation=1,
               subcarrier=0x02000000, tcoh=1, nnc=1, first=-0x800, step=0x1000, bins=1,
               sideband=0, reuse=1, window=1, wstart=10, wlen=20)
    peaks, noise, cells, passes = search(acq2, bits_b, codes, lanes)
    acq_step('reuse', acq2, -1, 'OK', result=(peaks, noise, cells, passes))
    lookup_step('look_reuse', acq2.tag, acq2, peaks, s0=1024 * (7 + acq.tag))

    # Field checks, in the order of the Commands table
    bad = [
        ('bad_desc', Acq(spc_in=6, spc_log=2), 'BAD_DESCRIPTOR'),
        ('bad_code', Acq(slot=255, length=4000), 'BAD_CODE'),
        ('bad_fold', Acq(length=1023, fold_log=1), 'BAD_SEARCH'),
        ('bad_bins', Acq(bins=0), 'BAD_SEARCH'),
        ('bad_sideband', Acq(sideband=1, spc_log=1), 'BAD_SEARCH'),
        ('bad_window', Acq(window=1, wstart=10, wlen=0), 'BAD_SEARCH'),
        ('bad_tcoh', Acq(length=lanes + 63, tcoh=1), 'BAD_TCOH'),
        ('bad_size', Acq(length=1023, tcoh=200, nnc=2), 'BAD_SEARCH'),
        # Code 3 names no spc or fold, so it is refused ahead of the descriptor and code checks
        ('bad_spc_code3', Acq(spc_in=40, spc_log=3), 'BAD_SEARCH'),
        ('bad_spc_code3_desc', Acq(spc_in=0, spc_log=3, slot=255, length=4000), 'BAD_SEARCH'),
        ('bad_fold_code3', Acq(spc_in=0, fold_log=3), 'BAD_SEARCH'),
    ]
    for name, a, status in bad:
        assert a.check(lanes) == status, name
        acq_step(name, a, -1, status)

    # A gap in the middle of the passes, then a reuse that finds no snapshot
    acq = Acq(tag=0x401, slot=0, length=1023, spc_in=8, tcoh=1, nnc=2, bins=3, step=0x4000)
    s_, fold, d, t, n, pf, p0, npn = acq.derived(lanes)
    codes = make_signal(rng, bits_a, acq, n, 100, 0.0, 0.6)
    idx = snapshot(codes)
    acq_step('gap_mid', acq, idx, 'OK', [0, 0, 0, 0], event='gap', delay=20000)
    acq_step('reuse_after_gap', Acq(tag=0x402, reuse=1, length=1023, nnc=2, bins=1), -1,
             'BAD_STATE')
    lookup_step('look_after_gap', 0x240)
    lookup_step('look_gap_mid', 0x401)

    # A gap, then a core reset, in the unfolding passes of a fold 4 search
    acq = Acq(tag=0x410, slot=2, length=4092, spc_in=8, fold_log=2, tcoh=1, nnc=1, bins=1,
              window=1, wstart=100, wlen=48)
    s_, fold, d, t, n, pf, p0, npn = acq.derived(lanes)
    idx = snapshot(make_signal(rng, bits_b, acq, n, 2170, 0.0, 0.6))
    acq_step('gap_post', acq, idx, 'OK', [0, 0, 0, 0], event='gap', delay=12000)
    lookup_step('look_gap_post', 0x410)
    acq_step('reset_post', Acq(tag=0x411, slot=2, length=4092, spc_in=8, fold_log=2, tcoh=1,
                               nnc=1, bins=1, window=1, wstart=100, wlen=48),
             idx, 'OK', event='reset', delay=12000)
    expected.append('norec reset_post')
    acq_step('reuse_first_clock', Acq(tag=0x412, slot=2, length=4092, spc_in=8, fold_log=2,
                                      reuse=1, tcoh=1, nnc=1, bins=1), -1, 'BAD_STATE')
    lookup_step('look_reset_post', 0x411)

    # A core reset while the capture writes the snapshot: no acknowledgment, no record and no
    # snapshot, and an ACQ in the first clock after the reset finds the snapshot invalid
    acq_step('reset_capture', Acq(tag=0x413, length=1023, nnc=2, bins=1), bpsk_snapshot, None,
             event='reset', delay=60)
    expected.append('norec reset_capture')
    acq_step('reuse_after_capture_reset', Acq(tag=0x414, reuse=1, length=1023, nnc=2, bins=1),
             -1, 'BAD_STATE')

    # Queue full, then an ABORT behind it while the first capture runs
    for i in range(6):
        status = 'BUSY' if i == 5 else 'ABORTED'
        acq_step(f'burst{i}', Acq(tag=0x500 + i, length=1023, nnc=2, bins=1), idx, status,
                 event='hold' if i == 0 else 'none')
    steps.append('abort 2 0 0 0 0 0 0 0 0 0 0 -1 none 0')
    expected.append('ack abort 00')
    expected.append(f'check abort {ABORT_CHECK_CLOCKS}')
    expected.append('order burst5 abort burst1 burst2 burst3 burst4 burst0')
    acq_step('reuse_after_abort', Acq(tag=0x510, reuse=1, length=1023, nnc=2, bins=1), -1,
             'BAD_STATE')

    # ABORT a few clocks after an ACQ, so it meets the ACQ while it starts or waits for its
    # capture, and the ACQ's acknowledgment waits behind the ABORT's own
    for delay in range(8):
        name = f'start_abort{delay}'
        acq_step(name, Acq(tag=0x600 + delay, length=1023, nnc=2, bins=1), bpsk_snapshot,
                 'ABORTED', event='abort', delay=delay)
        expected.append(f'ack {name}_abort 00')
        expected.append(f'order {name}_abort {name}')

    # The same with a queued ACQ behind a capture that never ends
    for delay in range(3):
        head, queued = f'held{delay}', f'queued{delay}'
        acq_step(head, Acq(tag=0x610 + delay, length=1023, nnc=2, bins=1), bpsk_snapshot,
                 'ABORTED', event='hold')
        acq_step(queued, Acq(tag=0x618 + delay, length=1023, nnc=2, bins=1), bpsk_snapshot,
                 'ABORTED', event='abort', delay=delay)
        expected.append(f'ack {queued}_abort 00')
        expected.append(f'order {queued}_abort {queued} {head}')

    # A second ACQ whose check ends around the clock in which the first one's capture ends,
    # so the queue and the capture acknowledgment meet in one of these clocks
    for delay in range(276, 296):
        first = Acq(tag=0x700 + 2 * (delay - 276), length=1023, nnc=2, bins=1, window=1,
                    wstart=660, wlen=64)
        second = Acq(tag=first.tag + 1, length=1023, nnc=2, bins=1, window=1, wstart=400,
                     wlen=64)
        for name, a, event in ((f'race_first{delay}', first, 'follow'),
                               (f'race_second{delay}', second, 'none')):
            peaks, noise, cells, passes = search(a, bits_a, snaps_codes[bpsk_snapshot], lanes)
            acq_step(name, a, bpsk_snapshot, 'OK',
                     result=(peaks, noise, cells, passes), event=event, delay=delay)

    # An ABORT while a new capture overwrites a valid snapshot: the snapshot is lost, the
    # result of the search before stays
    acq = Acq(tag=0x620, slot=0, length=1023, spc_in=8, tcoh=1, nnc=2, bins=1,
              window=1, wstart=650, wlen=100)
    peaks, noise, cells, passes = search(acq, bits_a, snaps_codes[bpsk_snapshot], lanes)
    acq_step('before_overwrite', acq, bpsk_snapshot, 'OK',
             result=(peaks, noise, cells, passes))
    kept = (acq, peaks)
    overwrite = Acq(tag=0x621, length=1023, nnc=2, bins=1)
    acq_step('overwrite', overwrite, bpsk_snapshot, 'ABORTED', event='abort', delay=150)
    expected.append('ack overwrite_abort 00')
    expected.append('order overwrite_abort overwrite')
    expected.append(f'words overwrite_abort 1 {-(-overwrite.derived(lanes)[4] // 16)}')
    acq_step('reuse_after_overwrite', Acq(tag=0x622, reuse=1, length=1023, nnc=2, bins=1), -1,
             'BAD_STATE')
    lookup_step('look_after_overwrite', 0x620, *kept)

    # A core reset in the passes of a search: no record, no result, no snapshot, and the next
    # search runs normally
    acq_step('reset_mid', Acq(tag=0x630, length=1023, nnc=2, bins=3, step=0x4000),
             bpsk_snapshot, 'OK', event='reset', delay=20000)
    expected.append('norec reset_mid')
    lookup_step('look_after_reset', 0x620)
    acq_step('reuse_after_reset', Acq(tag=0x631, reuse=1, length=1023, nnc=2, bins=1), -1,
             'BAD_STATE')
    acq = Acq(tag=0x632, slot=0, length=1023, spc_in=8, tcoh=1, nnc=2, bins=1,
              window=1, wstart=600, wlen=200)
    peaks, noise, cells, passes = search(acq, bits_a, snaps_codes[bpsk_snapshot], lanes)
    acq_step('after_reset', acq, bpsk_snapshot, 'OK',
             result=(peaks, noise, cells, passes))
    lookup_step('look_after_reset_search', acq.tag, acq, peaks)

    # Local maxima two cells apart at the end of a pass at spc 2: the last cell is near the one
    # two before it and must meet it in the list. The window is the first one on a noise
    # snapshot where that order of updates changes the list.
    acq = Acq(tag=0x701, slot=0, length=1023, spc_in=8, spc_log=1, tcoh=1, nnc=1, bins=1,
              window=1, wlen=8)
    s_, fold, d, t, n, pf, p0, npn = acq.derived(lanes)
    codes = make_signal(rng, bits_a, acq, n, 1910, 0.0, 0.3)
    idx = snapshot(codes)
    for start in range(0, 1016, 8):
        acq.wstart = start
        cells_seen = []
        search(acq, bits_a, codes, lanes, cells_seen)
        if near_at_pass_end(cells_seen, s_, pf, p0):
            break
    else:
        raise RuntimeError('no window with near maxima at the end of the pass')
    peaks, noise, cells, passes = search(acq, bits_a, codes, lanes)
    acq_step('near_last_cell', acq, idx, 'OK', result=(peaks, noise, cells, passes))

    # Duplicate tags, eviction and invalidation of the result table. Tag 0x800 enters first with
    # four valid peaks and then with one, so its newest entry has peaks 1 to 3 invalid while an
    # older entry of the tag still holds them, and those lookups must find nothing.
    def table_acq(tag, **kw):
        return Acq(tag=tag, slot=0, length=1023, spc_in=8, tcoh=1, nnc=2, **kw)

    probe = table_acq(0x800)
    s_, fold, d, t, n, pf, p0, npn = probe.derived(lanes)
    codes = make_signal(rng, bits_a, probe, n, 300, 0.0, 0.6)
    idx = snapshot(codes)

    def table_search(name, acq, **kw):
        result = search(acq, bits_a, codes, lanes)
        acq_step(name, acq, idx, 'OK', result=result, **kw)
        return result[0]

    full = table_search('table_full', table_acq(0x800, first=-0x4000, step=0x4000, bins=2,
                                                window=1, wstart=250, wlen=100))
    assert len(full) == 4
    table_search('table_other', table_acq(0x801, window=1, wstart=600, wlen=100))
    one = table_search('table_one', table_acq(0x800, window=1, wstart=5, wlen=1))
    assert len(one) == 1 and [e[2] for e in table.entries if e[0] == 0x800] == [full, one]
    lookup_step('look_table_one', 0x800)
    lookup_step('look_table_other', 0x801)

    # ABORT after the acknowledgment leaves a truncated record and no entry, and the entries
    # stay, so tag 0x800 still answers from its one-peak entry
    acq_step('table_aborted', table_acq(0x800, bins=3, step=0x4000), idx, 'OK', [0, 0, 0, 0, 2],
             event='abort', delay=20000)
    expected.append('ack table_aborted_abort 00')
    lookup_step('look_table_abort', 0x800)
    lookup_step('look_table_abort_other', 0x801)

    # Two more results push out the oldest entries, first the four-peak one of tag 0x800
    table_search('table_third', table_acq(0x802, window=1, wstart=900, wlen=1))
    table_search('table_evict1', table_acq(0x803, window=1, wstart=20, wlen=8))
    assert full not in [e[2] for e in table.entries]
    lookup_step('look_table_evict1', 0x800)
    lookup_step('look_table_evict1_other', 0x801)
    table_search('table_evict2', table_acq(0x804, window=1, wstart=400, wlen=8))
    assert table.newest(0x801) is None
    lookup_step('look_table_evict2_other', 0x801)
    lookup_step('look_table_evict2_third', 0x802)

    # A sample gap with the search idle empties the table. The search sees a front-end reset
    # only as this gap from the ingress.
    held = [e[0] for e in table.entries]
    gap_step('table_gap')
    for tag in held:
        lookup_step(f'look_table_gap_{tag:x}', tag)

    # So does a core reset, and a lookup in the first clock after it finds nothing
    table_search('table_refill', table_acq(0x805, window=1, wstart=300, wlen=4))
    reset_step('table_reset')
    lookup_step('look_table_reset', 0x805)
    table_search('table_after_reset', table_acq(0x805, window=1, wstart=280, wlen=40))
    lookup_step('look_table_after_reset', 0x805)

    # Coherent intervals of the shortest admitted length, NL + 64 samples, at spc 1, 2 and 4
    # with fold 2 and 4 and over several bins, so the replica preload of each new bin has the
    # least time before its pass. Also two groups a bin, a window and sideband mode.
    short_t = lanes + 64
    short_t_cases = {}
    for name, tag, spc_log, fold_log, bins, nnc, extra in (
            ('short_t_fold2', 0x800, 0, 1, 4, 1, {}),
            ('short_t_fold4', 0x801, 0, 2, 4, 1, {}),
            ('short_t_spc2_fold4', 0x802, 1, 2, 4, 2, {}),
            ('short_t_groups', 0x803, 0, 0, 3, 1, {}),
            ('short_t_window', 0x804, 0, 1, 3, 1, dict(window=1, wstart=30, wlen=20)),
            ('short_t_sideband', 0x805, 2, 2, 3, 1,
             dict(modulation=1, subcarrier=0x02000000, sideband=1))):
        length = short_t >> spc_log
        bits = load_code(8 + (tag & 0xF), length)
        acq = Acq(tag=tag, slot=8 + (tag & 0xF), length=length, spc_in=8, spc_log=spc_log,
                  fold_log=fold_log, tcoh=1, nnc=nnc, first=-0x40000, step=0x20000, bins=bins,
                  **extra)
        assert acq.check(lanes) == 'OK', name
        s_, fold, d, t, n, pf, p0, npn = acq.derived(lanes)
        codes = make_signal(rng, bits, acq, n, (37 * tag) % (length << spc_log), 0.0, 0.6)
        idx = snapshot(codes)
        peaks, noise, cells, passes = search(acq, bits, codes, lanes)
        acq_step(name, acq, idx, 'OK', record_words(peaks, noise, cells, passes, acq.tag))
        short_t_cases[name] = (acq, bits, idx, codes)

    # Three of them again with every preload seen done N clocks late, so the replay stops
    # before each pass and the lane array, power unit and scanner see idle clocks between
    # passes, with two groups a bin, with nnc 2 and post-passes, and in sideband mode
    for number, name in enumerate(('short_t_groups', 'short_t_spc2_fold4', 'short_t_sideband')):
        acq, bits, idx, codes = short_t_cases[name]
        acq.tag = 0x808 + number
        peaks, noise, cells, passes = search(acq, bits, codes, lanes)
        acq_step(f'{name}_late', acq, idx, 'OK',
                 record_words(peaks, noise, cells, passes, acq.tag), event='late',
                 delay=acq.derived(lanes)[4])

    # Codes whose last word holds one to three chips, so the replica streams cross that word
    # within a clock or two at spc 1, also at spc 2, with fold 2, with a one-chip window, and
    # with a code Doppler that steps two chips at a time and can jump over the one-chip word
    for name, tag, length, spc_log, fold_log, tcoh, nnc, extra in (
            ('short_word1', 0x810, 65, 0, 0, 2, 1, {}),
            ('short_word2', 0x811, 130, 0, 0, 1, 1, {}),
            ('short_word3', 0x812, 195, 0, 0, 1, 1, {}),
            ('short_word_spc2', 0x813, 193, 1, 0, 1, 1, {}),
            ('short_word_fold2', 0x814, 194, 0, 1, 1, 1, {}),
            ('short_word_window', 0x815, 193, 0, 0, 1, 1, dict(window=1, wstart=10, wlen=1)),
            ('short_word_jump', 0x816, 65, 0, 0, 4, 2,
             dict(spc_in=63, ratio=0xFFFFFFFF, first=0x01000000, step=0x00800000, bins=2))):
        bits = load_code(16 + (tag & 0xF), length)
        fields = dict(spc_in=8, first=0x000CC007, bins=1)
        fields.update(extra)
        acq = Acq(tag=tag, slot=16 + (tag & 0xF), length=length, spc_log=spc_log,
                  fold_log=fold_log, tcoh=tcoh, nnc=nnc, **fields)
        assert acq.check(lanes) == 'OK', name
        s_, fold, d, t, n, pf, p0, npn = acq.derived(lanes)
        codes = make_signal(rng, bits, acq, n, (53 * tag) % (length << spc_log), 0.0, 0.6)
        idx = snapshot(codes)
        peaks, noise, cells, passes = search(acq, bits, codes, lanes)
        acq_step(name, acq, idx, 'OK', record_words(peaks, noise, cells, passes, acq.tag))

    # Replica rate check, at and around both limits of the rate and of the Doppler word. With
    # ratio 0xFFFF_FFFF the code Doppler is dop - 1 for a positive Doppler word and dop for a
    # negative one, so at D = 51 and s = 1 the word 0x0505_0506 gives R = 2^32 + 51 x 0x0505_0505
    # = 2^33 - 1, a replica moving just under two chips a sample. An accepted ACQ runs its search,
    # and the passes must still run back to back.
    def rate_case(name, tag, slot, length, expect, **kw):
        fields = dict(spc_in=51, ratio=0xFFFFFFFF, nnc=1, bins=1)
        fields.update(kw)
        s_ = 1 << fields.get('spc_log', 0)
        fields.setdefault('tcoh', -(-(lanes + 64) // (length * s_)))
        acq = Acq(tag=tag, slot=slot, length=length, **fields)
        if expect != 'OK':
            acq_step(name, acq, -1, expect)
            return acq
        bits = load_code(slot, length)
        n = acq.derived(lanes)[4]
        codes = make_signal(rng, bits, acq, n, (29 * tag) % (length * s_), 0.0, 0.6)
        idx = snapshot(codes)
        result = search(acq, bits, codes, lanes)
        acq_step(name, acq, idx, 'OK', result=result, steady=True)
        lookup_step(f'look_{name}', acq.tag, acq, result[0])
        return acq

    def bin_rate(acq, b):
        return acq.rate(acq.doppler(b))

    top = 0x05050506
    step = 0x00100000
    # The limit at the first bin of a falling Doppler sweep, with fold 2, and at the last bin of
    # a rising one, with fold 4. One more at the last bin alone is refused.
    acq = rate_case('rate_top_first', 0x900, 32, 128, 'OK', first=top, step=-step, bins=3,
                    fold_log=1)
    assert bin_rate(acq, 0) == (1 << 33) - 1 and bin_rate(acq, 2) < bin_rate(acq, 0)
    acq = rate_case('rate_top_last', 0x901, 33, 128, 'OK', first=top - 2 * step, step=step,
                    bins=3, fold_log=2)
    assert bin_rate(acq, 2) == (1 << 33) - 1
    acq = rate_case('rate_over_last', 0x902, 34, 128, 'BAD_RATE', first=top + 1 - 2 * step,
                    step=step, bins=3)
    assert bin_rate(acq, 1) < 1 << 33 <= bin_rate(acq, 2)
    # Exactly 2^33 at D = 4, exactly -1 at s = 2 and D = 3, and exactly 0 at D = 4, where the
    # replica stands still
    acq = rate_case('rate_at_limit', 0x903, 34, 128, 'BAD_RATE', spc_in=4, first=0x40000001)
    assert bin_rate(acq, 0) == 1 << 33
    acq = rate_case('rate_minus_one', 0x904, 34, 128, 'BAD_RATE', spc_in=6, spc_log=1,
                    first=-0x2AAAAAAB)
    assert bin_rate(acq, 0) == -1
    acq = rate_case('rate_zero', 0x905, 35, 128, 'OK', spc_in=4, first=-0x40000000)
    assert bin_rate(acq, 0) == 0
    # A falling Doppler sweep whose rate drops below 0 at the last bin only
    acq = rate_case('rate_under_last', 0x906, 34, 128, 'BAD_RATE', spc_in=4, first=-0x3FF00000,
                    step=-step, bins=3)
    assert bin_rate(acq, 1) == 0 and bin_rate(acq, 2) < 0
    # Doppler sweeps that would wrap at the last bin are refused, although the wrapped words
    # would give admitted rates, and the sweeps that end on the extreme words are accepted
    for name, first, step_word in (('doppler_wrap_up', 0x7FF00000, step),
                                   ('doppler_wrap_down', -(1 << 31), -1)):
        acq = rate_case(name, 0x907 + (step_word < 0), 34, 128, 'BAD_RATE', spc_in=8,
                        ratio=0x00342C2D, first=first, step=step_word, bins=2)
        assert not -(1 << 31) <= acq.doppler(1) < 1 << 31
        assert 0 <= acq.rate(signed32(acq.doppler(1))) < 1 << 33
    acq = rate_case('doppler_top', 0x909, 36, 128, 'OK', spc_in=8, ratio=0x00342C2D,
                    first=0x7FFFFFFF - 2 * step, step=step, bins=3)
    assert acq.doppler(2) == (1 << 31) - 1
    acq = rate_case('doppler_bottom', 0x90A, 37, 128, 'OK', spc_in=8, ratio=0x00342C2D,
                    first=-(1 << 31) + 2 * step, step=-step, bins=3)
    assert acq.doppler(2) == -(1 << 31)
    # The example of the Commands section, 4 input samples a chip at s = 1 with ratio
    # 0xFFFF_FFFF: about 2.12 chips a sample is refused, 1.94 and 0.06 are accepted
    for name, tag, first, expect in (('rate_example_over', 0x90B, 0x48000000, 'BAD_RATE'),
                                     ('rate_example_high', 0x90C, 0x3C000000, 'OK'),
                                     ('rate_example_low', 0x90D, -0x3C000000, 'OK')):
        rate_case(name, tag, 38 + tag - 0x90B, 128, expect, spc_in=4, first=first)

    # Random ACQs whose first or last bin lies within a few Doppler units of a limit: the rate
    # 0 or 2^33, or the Doppler word -2^31 or 2^31 - 1, with random D, s, ratio, bins and step.
    # The edge of a rate limit is the first Doppler word at which the rate passes it, found by
    # bisection over the exact rate, since the rate never falls as the Doppler word rises. The
    # sweep mostly runs from that bin into the admitted range, and sometimes the other way.
    def first_word(test):
        low, high = -(1 << 31), 1 << 31
        if not test(high - 1):
            return None
        while low < high:
            middle = (low + high) // 2
            if test(middle):
                high = middle
            else:
                low = middle + 1
        return low

    pick = np.random.default_rng(41)
    bits = load_code(48, 128)
    random_snaps = {}
    for case in range(40):
        spc_log = int(pick.integers(0, 3))
        d = int(pick.integers(1, 63 >> spc_log)) if case % 4 else 63 >> spc_log
        limit = ('rate_top', 'rate_bottom', 'doppler_top', 'doppler_bottom')[case % 4]
        if limit.startswith('doppler'):
            ratio = int(pick.integers(1, 1 << 26))
        else:
            ratio = 0xFFFFFFFF if case % 3 == 0 else int(pick.integers(1 << 28, 1 << 32))
        acq = Acq(tag=0x930 + case, slot=48, length=128, spc_in=d << spc_log, spc_log=spc_log,
                  ratio=ratio, tcoh=1, nnc=1)
        if limit == 'rate_top':
            edge = first_word(lambda w: acq.rate(w) >= 1 << 33)
        elif limit == 'rate_bottom':
            edge = first_word(lambda w: acq.rate(w) >= 0)
        else:
            edge = None
        if edge is None:
            edge = (1 << 31) if limit in ('rate_top', 'doppler_top') else -(1 << 31)
        word = edge + int(pick.integers(-2, 2))
        bins = int(pick.integers(1, 9))
        at_first = bool(pick.integers(0, 2))
        inward = -1 if limit.endswith('top') else 1
        step_word = int(pick.integers(1, 1 << 20)) * inward * (1 if at_first else -1)
        if pick.integers(0, 4) == 0:
            step_word = -step_word
        if at_first:
            first = word
        else:
            first = word - (bins - 1) * step_word
        if not -(1 << 31) <= first < 1 << 31:
            first, step_word = word, -step_word
        acq.first, acq.step, acq.bins = first & MASK32, step_word & MASK32, bins
        verdict = acq.check(lanes)
        name = f'rate_random{case}'
        if verdict != 'OK':
            acq_step(name, acq, -1, verdict)
            continue
        if spc_log not in random_snaps:
            n = acq.derived(lanes)[4]
            codes = make_signal(rng, bits, acq, n, 5, 0.0, 0.6)
            random_snaps[spc_log] = (snapshot(codes), codes)
        idx, codes = random_snaps[spc_log]
        acq_step(name, acq, idx, 'OK', result=search(acq, bits, codes, lanes), steady=True)

    # A refused ACQ changes no state. It is refused while the search before it runs, with the
    # same D and N, and a reuse of that search's snapshot follows at once. Had the refused ACQ
    # been queued, it would have captured a snapshot of its own before the reuse.
    bits = load_code(41, 128)
    keep = Acq(tag=0x910, slot=41, length=128, spc_in=4, ratio=0xFFFFFFFF, tcoh=2, nnc=1,
               first=0x3C000000, step=0x01000000, bins=2)
    n = keep.derived(lanes)[4]
    codes = make_signal(rng, bits, keep, n, 77, 0.0, 0.6)
    idx = snapshot(codes)
    result = search(keep, bits, codes, lanes)
    acq_step('refuse_before', keep, idx, 'OK', result=result, event='follow', delay=0)
    refused = Acq(tag=0x911, slot=41, length=128, spc_in=4, ratio=0xFFFFFFFF, tcoh=2, nnc=1,
                  first=0x48000000, bins=1)
    assert refused.derived(lanes)[2:5] == keep.derived(lanes)[2:5]
    acq_step('refuse_rate', refused, idx, 'BAD_RATE', event='follow', delay=0)
    after = Acq(tag=0x912, slot=41, length=128, spc_in=4, ratio=0xFFFFFFFF, tcoh=2, nnc=1,
                first=-0x3C000000, bins=1, reuse=1)
    after_result = search(after, bits, codes, lanes)
    acq_step('refuse_after', after, -1, 'OK', result=after_result)
    lookup_step('look_refuse_before', keep.tag, keep, result[0])
    lookup_step('look_refuse_rate', refused.tag)
    lookup_step('look_refuse_after', after.tag, after, after_result[0],
                s0=1024 * (7 + keep.tag))

    # The fastest replica on codes of 1, 2, 3 and 4 chips, so nearly every step moves two chips
    # and wraps, with the unfolding passes of a 2-chip code at fold 2 and a 4-chip one at fold 4
    for name, tag, slot, length, fold_log in (('fast_one_chip', 0x920, 42, 1, 0),
                                              ('fast_two_chips', 0x921, 43, 2, 1),
                                              ('fast_three_chips', 0x922, 44, 3, 0),
                                              ('fast_four_chips', 0x923, 45, 4, 2)):
        rate_case(name, tag, slot, length, 'OK', first=top, fold_log=fold_log)
    # Code reads at the fastest rate: fold 4 on a 1,020-chip code, where the eight sub-streams of
    # the two units each cross a word every 32 samples, and fold 4 at the shortest coherent
    # interval, where the fresh preload of each bin has the least time
    rate_case('fast_reads', 0x924, 46, 1020, 'OK', first=top, step=-step, bins=2, fold_log=2)
    rate_case('fast_short_t', 0x925, 47, 128, 'OK', first=top - 3 * step, step=step, bins=4,
              fold_log=2)

    with open(f'{out}/codes.hex', 'w') as f:
        for addr in sorted(code_words):
            f.write(f'{addr:04x} {code_words[addr]:016x}\n')
    with open(f'{out}/snapshots.hex', 'w') as f:
        for i, words in enumerate(snaps):
            f.write(f'{i} {len(words)}\n')
            for w in words:
                f.write(f'{w:016x}\n')
    with open(f'{out}/steps.txt', 'w') as f:
        f.write('\n'.join(steps) + '\n')
    with open(f'{out}/expected.txt', 'w') as f:
        f.write('\n'.join(expected) + '\n')


def check(out):
    exp = [line.split() for line in open(f'{out}/expected.txt') if line.strip()]
    exp.insert(0, ['idle', 'initial'] + RESET_STATE.split())
    try:
        got = [line.split() for line in open(f'{out}/log.txt') if line.strip()]
    except OSError:
        print('FAIL: no testbench log')
        return 1
    if not got or got[-1] != ['end']:
        print('FAIL: testbench log is incomplete')
        return 1
    got_acks = {}
    got_recs = {}
    got_looks = {}
    got_words = {}
    got_idle = {}
    got_clock = {}
    got_waits = {}
    got_checks = {}
    ack_order = []
    for g in got:
        if g[0] == 'ack':
            got_acks.setdefault(g[1], []).append(g[2])
            ack_order.append(g[1])
        elif g[0] == 'rec':
            got_recs.setdefault(g[1], []).append(g[2:])
        elif g[0] == 'words':
            got_words[g[1]] = int(g[2])
        elif g[0] == 'look':
            got_looks.setdefault((g[1], g[2]), []).append(g[3:])
        elif g[0] == 'idle' and len(g) == 12:
            got_idle.setdefault(g[1], []).append(g[2:])
        elif g[0] == 'clock' and len(g) == 4:
            got_clock.setdefault(g[1], []).append([int(x) for x in g[2:]])
        elif g[0] == 'waits' and len(g) == 3:
            got_waits.setdefault(g[1], []).append(int(g[2]))
        elif g[0] == 'check' and len(g) == 3:
            got_checks.setdefault(g[1], []).append(int(g[2]))
        elif g[0] != 'end':
            print(f'FAIL: unparsed log line {" ".join(g)}')
            return 1
    passed = failed = 0
    for e in exp:
        name = e[1]
        if e[0] == 'ack':
            have = got_acks.get(name, [])
            ok = have == [e[2]]
            detail = f'ack {have} expected {e[2]}'
        elif e[0] == 'order':
            have = [n for n in ack_order if n in e[1:]]
            ok = have == e[1:]
            detail = f'acknowledgment order {have} expected {e[1:]}'
        elif e[0] == 'words':
            have = got_words.get(name)
            ok = have is not None and int(e[2]) <= have < int(e[3])
            detail = f'snapshot words written before the ABORT {have}, expected {e[2]} to {e[3]}'
        elif e[0] == 'idle':
            have = got_idle.get(name, [])
            ok = have == [e[2:]]
            detail = f'state after the reset {have} expected {e[2:]}'
        elif e[0] == 'clock':
            have = got_clock.get(name, [])
            ok = len(have) == 1 and have[0][0] >= int(e[2]) and have[0][1] == 0
            detail = (f'lane clock edges (search, idle) {have}, expected at least {e[2]} '
                      f'and 0')
        elif e[0] == 'waits':
            have = got_waits.get(name, [])
            ok = len(have) == 1 and have[0] >= int(e[2])
            detail = f'clocks the replay waited for late preloads {have}, expected at least {e[2]}'
        elif e[0] == 'steady':
            have = got_waits.get(name, [])
            ok = have == [0]
            detail = f'clocks the replay waited for preloads {have}, expected none'
        elif e[0] == 'check':
            have = got_checks.get(name, [])
            ok = have == [int(e[2])]
            detail = f'clocks from the handshake to the decision {have}, expected {e[2]}'
        elif e[0] == 'noack':
            have = got_acks.get(name, [])
            ok = not have
            detail = f'acknowledgment {have} expected none'
        elif e[0] == 'norec':
            have = got_recs.get(name, [])
            ok = not have
            detail = f'record {have} expected none'
        elif e[0] == 'look':
            have = [[int(x, 16) for x in h] for h in got_looks.get((name, e[2]), [])]
            want = [int(x, 16) for x in (e[3:11] if e[3] == '1' else e[3:4])]
            # A missing entry returns all fields 0, so only the found bit is compared
            ok = len(have) == 1 and (have[0] == want or (want == [0] and have[0][:1] == [0]))
            detail = f'lookup peak {e[2]} {have} expected {want}'
        else:
            have = got_recs.get(name, [])
            ok = len(have) == 1
            if ok:
                words = [int(x, 16) for x in have[0]]
                want = [int(x, 16) for x in e[2:]]
                if len(want) == 6:
                    words[5] &= (1 << 34) - 1
                    ok = words[:6] == want and words[6] == 0
                else:
                    # A truncated record: no valid peak, and the flags given or truncated and gap
                    flags = want[4] if len(want) == 5 else 6
                    ok = all(w == 0 for w in words[:4]) and words[6] == flags
            detail = f'record {have} expected {e[2:]}'
        if ok:
            passed += 1
        else:
            failed += 1
            print(f'FAIL {name}: {detail}')
    expected_recs = {e[1] for e in exp if e[0] in ('rec', 'norec')}
    for name in got_recs:
        if name not in expected_recs:
            failed += 1
            print(f'FAIL {name}: unexpected record {got_recs[name]}')
    expected_acks = {e[1] for e in exp if e[0] == 'ack'}
    for name in got_acks:
        if name not in expected_acks:
            failed += 1
            print(f'FAIL {name}: unexpected acknowledgment {got_acks[name]}')
    expected_checks = {e[1] for e in exp if e[0] == 'check'}
    for name in got_checks:
        if name not in expected_checks:
            failed += 1
            print(f'FAIL {name}: unexpected command check {got_checks[name]}')
    print(f'{passed} passed, {failed} failed')
    return 1 if failed else 0


def target_acq():
    # A full 1,023-chip search: 21 bins of 500 Hz at 4 input samples a chip, spc 2, fold 1
    return Acq(tag=0x601, slot=0, length=1023, spc_in=8, spc_log=1, tcoh=1, nnc=1,
               first=-0x4000 * 10, step=0x4000, bins=21)


def gen_targets(out, lanes):
    """Stimulus and expected records for the measured search, followed by searches at the
    shortest coherent interval, NL + 64 samples, with folding at spc 1 and 2, and on a code
    whose last word holds one chip."""
    rng = np.random.default_rng(23)
    bits = [int(v) for v in rng.integers(0, 2, 1023)]
    acq = target_acq()
    s_, fold, d, t, n, pf, p0, npn = acq.derived(lanes)
    codes = make_signal(rng, bits, acq, n, 1500, 0.0, 0.6)
    peaks, noise, cells, passes = search(acq, bits, codes, lanes)
    code_words = {}
    snaps = []
    steps = []
    expected = []

    def add(name, acq, bits, codes, peaks, noise, cells, passes):
        assert acq.check(lanes) == 'OK', name
        for w in range(-(-acq.length // 64)):
            code_words[acq.slot * 32 + w] = sum(bits[w * 64 + j] << j for j in range(64)
                                                if w * 64 + j < acq.length)
        n = acq.derived(lanes)[4]
        snaps.append([sum(codes[w * 16 + j] << (4 * j) for j in range(16) if w * 16 + j < n)
                      for w in range(-(-n // 16))])
        steps.append(f"{name} 1 {' '.join(f'{a:08x}' for a in acq.args())} "
                     f"{acq.spc_in} {acq.modulation} {acq.ratio:08x} {acq.subcarrier:08x} "
                     f"{len(snaps) - 1} none 0")
        expected.append(f'ack {name} 00')
        expected.append(f'check {name} {ACQ_CHECK_CLOCKS}')
        expected.append(f'rec {name} ' + ' '.join(
            f'{w:016x}' for w in record_words(peaks, noise, cells, passes, acq.tag)))

    add('full_search', acq, bits, codes, peaks, noise, cells, passes)
    short_t = lanes + 64
    for name, tag, slot, spc_log, fold_log, length in (
            ('short_t_fold2', 0x602, 2, 0, 1, short_t),
            ('short_t_fold4', 0x603, 3, 0, 2, short_t),
            ('short_t_spc2_fold4', 0x604, 4, 1, 2, short_t // 2),
            ('short_word', 0x605, 6, 0, 0, lanes + 1)):
        code = [int(v) for v in rng.integers(0, 2, length)]
        extra = Acq(tag=tag, slot=slot, length=length, spc_in=4, spc_log=spc_log,
                    fold_log=fold_log, ratio=0x002A8E4C, tcoh=-(-short_t // (length << spc_log)),
                    nnc=1, first=835591, step=142826, bins=1 if name == 'short_word' else 4)
        assert extra.check(lanes) == 'OK', name
        n = extra.derived(lanes)[4]
        noise_codes = [int(v) for v in rng.integers(0, 16, n)]
        add(name, extra, code, noise_codes, *search(extra, code, noise_codes, lanes))
    # The same interval with fold 4 at the fastest rate the rate check admits, 2^33 - 1 at the
    # last bin, where each sub-stream crosses a word about every 32 samples and the passes must
    # still run back to back
    code = [int(v) for v in rng.integers(0, 2, short_t)]
    fast = Acq(tag=0x606, slot=7, length=short_t, spc_in=51, spc_log=0, fold_log=2,
               ratio=0xFFFFFFFF, tcoh=1, nnc=1, first=0x05050506 - 3 * 0x00100000,
               step=0x00100000, bins=4)
    assert fast.rate(fast.doppler(3)) == (1 << 33) - 1
    noise_codes = [int(v) for v in rng.integers(0, 16, fast.derived(lanes)[4])]
    add('fast_short_t', fast, code, noise_codes, *search(fast, code, noise_codes, lanes))
    expected.append('steady fast_short_t')
    with open(f'{out}/codes.hex', 'w') as f:
        for addr in sorted(code_words):
            f.write(f'{addr:04x} {code_words[addr]:016x}\n')
    with open(f'{out}/snapshots.hex', 'w') as f:
        for i, words in enumerate(snaps):
            f.write(f'{i} {len(words)}\n' + ''.join(f'{w:016x}\n' for w in words))
    with open(f'{out}/steps.txt', 'w') as f:
        f.write('\n'.join(steps) + '\n')
    with open(f'{out}/expected.txt', 'w') as f:
        f.write('\n'.join(expected) + '\n')


def targets(out, lanes):
    """Record check, lane utilization and cycles against the pass formula."""
    status = check(out)
    acq = target_acq()
    s, fold, d, t, n, pf, p0, npn = acq.derived(lanes)
    groups = -(-npn // lanes)
    main = acq.bins * groups
    utilization = npn / (groups * lanes)
    cycles = None
    for line in open(f'{out}/log.txt'):
        f = line.split()
        if f[0] == 'rec' and f[1] == 'full_search':
            cycles = 64 * (int(f[7], 16) >> 34)
            passes = (int(f[7], 16) >> 16) & ((1 << 18) - 1)
            held = sum((int(f[2 + i], 16) >> 44) & 1 for i in range(4))
    if cycles is None:
        print('FAIL: no record for the measured search')
        return 1
    # The requirements' pass formula counts the main passes, bins x phase groups, so the
    # post-passes must fit inside its 3%. The other two figures are printed for reference.
    formula = n * main
    spec_post = (held if fold > 1 else 0) + (1 if held else 0)
    run_formula = n * (main + spec_post)
    plan_formula = n * (main + held * (fold + 2))
    excess = cycles / formula - 1
    print(f'lanes {lanes}, 1,023-chip code, spc 2, fold 1, {acq.bins} bins, {held} held peaks, '
          f'main passes {main}, post-passes {passes - main}: '
          f'lane utilization {100 * utilization:.2f}% (target at least 95%)')
    print(f'cycles {cycles} (record resolution 64) against the pass formula N x bins x groups = '
          f'{formula}: {100 * excess:+.2f}% (target within 3%)')
    print(f'for reference: N x passes run = {run_formula} ({100 * (cycles / run_formula - 1):+.2f}%), '
          f'N x (main + {fold + 2} passes a held peak) = {plan_formula} '
          f'({100 * (cycles / plan_formula - 1):+.2f}%), neither gated')
    ok = passes == main + spec_post and utilization >= 0.95 and abs(excess) <= 0.03
    return 0 if status == 0 and ok else 1


if __name__ == '__main__':
    if sys.argv[1] == 'gen':
        gen(sys.argv[2], int(sys.argv[3]))
    elif sys.argv[1] == 'gen-targets':
        gen_targets(sys.argv[2], int(sys.argv[3]))
    elif sys.argv[1] == 'targets':
        sys.exit(targets(sys.argv[2], int(sys.argv[3])))
    else:
        sys.exit(check(sys.argv[2]))
