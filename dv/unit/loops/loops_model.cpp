// Reference model of the loop arithmetic, written from the loop arithmetic section of the specification
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <algorithm>
#include <map>
#include <vector>

namespace {

struct Pf {
    uint32_t m;
    int e;
};

struct State {
    int64_t freq = 0;
    int64_t rate = 0;
    int64_t code = 0;
    uint32_t last_carrier = 0;
    uint32_t last_epoch = 0;
    int16_t history_i = 0;
    int16_t history_q = 0;
    bool history_valid = false;
    uint8_t task = 0;
    bool valid = false;
};

constexpr int ROWS = 17;
int64_t table_entries[ROWS][5];
bool table_loaded = false;
std::map<int, State> states;

const int64_t ATAN[16] = {131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
                          652,    326,   163,   81,    41,    20,    10,   5};

int bitlen(uint64_t v) {
    int n = 0;
    while (v) {
        n++;
        v >>= 1;
    }
    return n;
}

int64_t asr(int64_t v, int k) { return v >> k; }  // arithmetic on gcc

// Normalization of a set of values to s16 with one shared shift
void normalize(const int64_t *in, int count, int16_t *out) {
    uint64_t max = 0;
    for (int k = 0; k < count; k++) {
        uint64_t a = in[k] < 0 ? uint64_t(-in[k]) : uint64_t(in[k]);
        if (a > max) max = a;
    }
    int s = bitlen(max) - 15;
    for (int k = 0; k < count; k++) {
        int64_t v = s > 0 ? asr(in[k], s) : in[k] * (int64_t(1) << -s);
        out[k] = int16_t(v);
    }
}

int32_t wrap20(int64_t v) { return int32_t(v & 0xfffff); }

// Vectoring: returns angle (2^-16 cycle) and magnitude
void vector(int16_t a, int16_t b, bool four_quadrant, int16_t *angle, int32_t *magnitude) {
    int64_t x = 4 * int64_t(a), y = 4 * int64_t(b), z = 0;
    if (x < 0) {
        x = -x;
        y = -y;
        z = four_quadrant ? (1 << 19) : 0;
    }
    for (int i = 0; i < 16; i++) {
        int64_t xs = asr(x, i), ys = asr(y, i);
        if (y >= 0) {
            x = x + ys;
            y = y - xs;
            z = z + ATAN[i];
        } else {
            x = x - ys;
            y = y + xs;
            z = z - ATAN[i];
        }
    }
    uint32_t zr = uint32_t(wrap20(z + 8));
    *angle = int16_t(uint16_t(zr >> 4));
    *magnitude = int32_t(x);
}

int16_t divide(int32_t mag_e, int32_t mag_l) {
    int64_t big_x = int64_t(mag_e) + mag_l, big_y = int64_t(mag_e) - mag_l;
    if (big_x == 0) return 0;
    int64_t x = big_x >> 1, y = asr(big_y, 1), z = 0;
    for (int i = 0; i < 16; i++) {
        if (y >= 0) {
            y -= x >> i;
            z += int64_t(1) << (18 - i);
        } else {
            y += x >> i;
            z -= int64_t(1) << (18 - i);
        }
    }
    int64_t q = asr(z + 4, 3);
    if (q > 32767) q = 32767;
    if (q < -32768) q = -32768;
    return int16_t(q);
}

Pf norm(uint64_t v) {
    if (v == 0) return {0, 0};
    int n = bitlen(v);
    uint32_t m = n >= 16 ? uint32_t(v >> (n - 16)) : uint32_t(v << (16 - n));
    return {m, n - 16};
}

Pf mul(Pf a, Pf b) {
    uint64_t p = uint64_t(a.m) * b.m;
    if (p >= (uint64_t(1) << 31)) return {uint32_t(p >> 16), a.e + b.e + 16};
    return {uint32_t((p >> 15) & 0xffff), a.e + b.e + 15};
}

int row(Pf x) {
    int k = x.e + 10;
    if (k >= 0) return 256;
    uint64_t v = -k >= 64 ? 0 : (uint64_t(x.m) >> -k);
    uint64_t j = (v + 1) >> 1;
    return j > 256 ? 256 : int(j);
}

int64_t term(int16_t d, Pf g) {
    int64_t p = int64_t(d) * int64_t(g.m);
    int k = g.e + 48;
    if (k >= 0) return k >= 64 ? 0 : int64_t(uint64_t(p) << k);
    return asr(p, -k > 63 ? 63 : -k);
}

int64_t add(int64_t a, int64_t b) { return int64_t(uint64_t(a) + uint64_t(b)); }

// Exact sum held to s64
constexpr int64_t saturate(__int128 v) {
    return v > INT64_MAX ? INT64_MAX : v < INT64_MIN ? INT64_MIN : int64_t(v);
}

struct CodeUpdate {
    int64_t state;
    int64_t word;
};

// Code rate state C' and word Wr from C, T(e_d, k1), T(e_d, k2) and dW times carrier_ratio.
// The word, not the state, is held to the rate that TRK admits for the code length.
constexpr CodeUpdate code_update(int64_t code, int64_t proportional, int64_t integral, int64_t aid,
                                 int64_t wmax) {
    const int64_t state = saturate(__int128(saturate(__int128(code) + integral)) + aid);
    const int64_t word = saturate(__int128(state) + proportional) >> 32;
    return {state, word < 1 ? 1 : word > wmax ? wmax : word};
}

// Hand-worked saturation cases

// 0x7FFF_FF00 with a DLL correction of 8,900 words writes 0x7FFF_FFFF, and C keeps its value
static_assert(code_update(0x7FFFFF00LL << 32, 8900LL << 32, 0, 0, 0x7FFFFFFF).word == 0x7FFFFFFF);
static_assert(code_update(0x7FFFFF00LL << 32, 8900LL << 32, 0, 0, 0x7FFFFFFF).state ==
              0x7FFFFF0000000000LL);

// 300 words into C from 255 words below the top hold C at 2^63 - 1
static_assert(code_update(0x7FFFFF00LL << 32, 0, 300LL << 32, 0, 0x7FFFFFFF).state ==
              0x7FFFFFFFFFFFFFFFLL);
static_assert(code_update(0x7FFFFF00LL << 32, 0, 300LL << 32, 0, 0x7FFFFFFF).word == 0x7FFFFFFF);

// a turn of 4,096 words down from the top
static_assert(code_update(INT64_MAX, 0, -(0x1000LL << 32), 0, 0x7FFFFFFF).state ==
              0x7FFFEFFFFFFFFFFFLL);
static_assert(code_update(INT64_MAX, 0, -(0x1000LL << 32), 0, 0x7FFFFFFF).word == 0x7FFFEFFF);

// the DLL sum saturates before the aiding is added: 2^63 - 51, where one sum would give 2^63 - 1
static_assert(code_update(INT64_MAX - 10, 0, 100, -50, 0x7FFFFFFF).state ==
              0x7FFFFFFFFFFFFFCDLL);

// aiding of 1,000 carrier words at a ratio of 0xFFFF_FFFF from 255 words below the top
static_assert(code_update(0x7FFFFF00LL << 32, 0, 0, 1000LL * 0xFFFFFFFFLL, 0x7FFFFFFF).state ==
              INT64_MAX);

// the largest aiding down, -2^31 times 0xFFFF_FFFF, from -2^62
static_assert(code_update(-(1LL << 62), 0, 0, -(1LL << 31) * 0xFFFFFFFFLL, 0x7FFFFFFF).state ==
              INT64_MIN);

// C held at -2^63 from 5 above it, the word clamps to 1, and C climbs back from -2^63
static_assert(code_update(INT64_MIN + 5, -(1LL << 40), -10, -1, 0x7FFFFFFF).state == INT64_MIN);
static_assert(code_update(INT64_MIN + 5, -(1LL << 40), -10, -1, 0x7FFFFFFF).word == 1);
static_assert(code_update(INT64_MIN, 0, 1LL << 62, 0, 0x7FFFFFFF).state == -(1LL << 62));
static_assert(code_update(INT64_MIN, 0, 1LL << 62, 0, 0x7FFFFFFF).word == 1);

// below 512 chips only the word is limited, to len << 22
static_assert(code_update(0x20000000LL << 32, 0, 0, 0, 64LL << 22).state == 0x2000000000000000LL);
static_assert(code_update(0x20000000LL << 32, 0, 0, 0, 64LL << 22).word == 0x10000000);

void load_table(const char *path) {
    FILE *f = fopen(path, "r");
    if (!f) {
        fprintf(stderr, "loops_model: cannot open %s\n", path);
        exit(2);
    }
    char line[512];
    if (!fgets(line, sizeof line, f)) exit(2);
    int rows = 0;
    while (fgets(line, sizeof line, f)) {
        int v[6];
        if (sscanf(line, "%d,%d,%d,%d,%d,%d", &v[0], &v[1], &v[2], &v[3], &v[4], &v[5]) != 6 ||
            v[0] != rows || rows >= ROWS) {
            fprintf(stderr, "loops_model: bad table line %s", line);
            exit(2);
        }
        for (int c = 0; c < 5; c++) table_entries[rows][c] = v[1 + c];
        rows++;
    }
    fclose(f);
    if (rows != ROWS) {
        fprintf(stderr, "loops_model: table has %d rows\n", rows);
        exit(2);
    }
    table_loaded = true;
}

// Coefficient at index j (Bn*T times 512), interpolated between rows 1/32 apart
Pf coefficient(int j, int column) {
    const int i = j >> 4, f = j & 15;
    int64_t v = table_entries[i][column];
    if (i < ROWS - 1) v += asr((table_entries[i + 1][column] - v) * f, 4);
    Pf c = norm(uint64_t(v));
    c.e -= 14;
    return c;
}

// Ratio mode of the CORDIC, about 2^15 y / x
uint32_t ratio(uint32_t y_in, uint32_t x_in) {
    int64_t x = x_in, y = y_in, z = 0;
    for (int i = 0; i < 16; i++) {
        if (y >= 0) {
            y -= x >> i;
            z += int64_t(1) << (18 - i);
        } else {
            y += x >> i;
            z -= int64_t(1) << (18 - i);
        }
    }
    return uint32_t((z + 4) >> 3);
}

// 64-bit state value times a gain, in four 16-bit pieces
int64_t scale_state(int64_t v, Pf g) {
    uint64_t total = 0;
    for (int k = 0; k < 4; k++) {
        int64_t piece = k == 3 ? int64_t(int16_t(uint16_t(uint64_t(v) >> 48)))
                               : int64_t((uint64_t(v) >> (16 * k)) & 0xffff);
        int64_t p = piece * int64_t(g.m);
        int s = g.e + 16 * k;
        uint64_t shifted;
        if (s >= 0) shifted = s >= 64 ? 0 : uint64_t(p) << s;
        else shifted = uint64_t(asr(p, -s > 63 ? 63 : -s));
        total += shifted;
    }
    return int64_t(total);
}

struct Gains {
    Pf g1, g2, g3, h1, h2, k1, k2, a;
};

// Interval ratio y / x as a gain, about y / x, for y and x below 2^23
Pf interval_ratio(uint32_t y, uint32_t x) {
    const Pf top = norm(y), bottom = norm(x);
    return mul(norm(ratio(top.m, bottom.m)), {32768, top.e - bottom.e - 30});
}

// Gains of the three loops from their bandwidths, the interval lengths and the spacing
Gains loop_gains(int pll_bw, int fll_bw, int dll_bw, uint32_t samples, uint32_t next_samples,
                 int early_spacing, uint32_t code_rate, int modulation) {
    const Pf scale = {53740, -44};
    const Pf unity = {32768, -15};
    const Pf n = norm(samples);
    Pf u, x, ux;
    int j;
    auto terms = [&](int bw) {
        u = mul(norm(uint32_t(bw)), scale);
        x = mul(u, n);
        ux = mul(u, x);
        j = row(x);
    };

    // interval ratios a = N_next / N and b = N / N_next
    Pf a = unity, b = unity;
    if (next_samples != samples && next_samples != 0) {
        a = interval_ratio(next_samples, samples);
        b = interval_ratio(samples, next_samples);
    }

    // spacing factor: BPSK, the steeper BOC(1,1) main lobe, or the TMBOC lobe with its
    // BOC(6,1) chips
    const int64_t p = int64_t(early_spacing) * int64_t(code_rate >> 16);
    Pf sigma;
    if (modulation == 0) {
        const int64_t spacing = std::min<int64_t>(std::max<int64_t>(65536 - p, 4096), 65535);
        sigma = {uint32_t(spacing), -15};
    } else {
        const int64_t full = modulation == 2 ? 24164 : 43691;
        const int64_t spacing = std::min<int64_t>(std::max<int64_t>(full - 2 * p, 256), 65535);
        sigma = {uint32_t(spacing), -16};
    }

    Gains g;
    g.a = a;
    terms(pll_bw);
    g.g1 = mul(mul(coefficient(j, 0), u), b);
    g.g2 = mul(coefficient(j, 1), ux);
    g.g3 = mul(coefficient(j, 2), mul(ux, x));
    terms(fll_bw);
    g.h1 = mul(coefficient(j, 3), u);
    g.h2 = mul(coefficient(j, 4), ux);
    terms(dll_bw);
    g.k1 = mul(mul(mul(coefficient(j, 3), u), sigma), b);
    g.k2 = mul(mul(coefficient(j, 4), ux), sigma);
    return g;
}

double value(Pf g) { return double(g.m) * std::ldexp(1.0, g.e); }

}  // namespace

extern "C" {

void loops_model_init(const char *table_path) {
    load_table(table_path);
    states.clear();
}

void loops_model_reset() { states.clear(); }

// Entry of the correction table and its step to the next row; returns 0 outside it
int loops_model_entry(int row, int column, int *base, int *step) {
    *base = 0;
    *step = 0;
    if (!table_loaded || row < 0 || row >= ROWS || column < 0 || column >= 5) return 0;
    *base = int(table_entries[row][column]);
    *step = row + 1 < ROWS ? int(table_entries[row + 1][column] - table_entries[row][column]) : 0;
    return 1;
}

// Gains as real numbers, NCO cycles (or chips) per sample per cycle (or chip) of discriminator
void loops_model_gains(int pll_bw, int fll_bw, int dll_bw, int samples, int early_spacing,
                       int code_rate, int modulation, double *pll_gains, double *fll_gains, double *dll_gains) {
    const Gains g = loop_gains(pll_bw, fll_bw, dll_bw, uint32_t(samples), uint32_t(samples),
                               early_spacing, uint32_t(code_rate), modulation);
    pll_gains[0] = value(g.g1);
    pll_gains[1] = value(g.g2);
    pll_gains[2] = value(g.g3);
    fll_gains[0] = value(g.h1);
    fll_gains[1] = value(g.h2);
    dll_gains[0] = value(g.k1);
    dll_gains[1] = value(g.k2);
}

// Code rate state C of a channel, 0 when it has none
long long loops_model_code_state(int channel) {
    const auto found = states.find(channel);
    return found == states.end() ? 0 : found->second.code;
}

// Every dump produces an update; returns 1
int loops_model_dump(int channel, int task, int flags, int carrier_freq, int code_rate, int ratio,
                     int pll_bw, int fll_bw, int dll_bw, int samples, int next_samples,
                     int early_spacing, int code_len, int modulation, int epoch_time, int e_i,
                     int e_q, int p_i, int p_q, int l_i, int l_q,
                     int *carrier_word, int *code_word, int *pll_error, int *fll_error,
                     int *dll_error) {
    if (!table_loaded) {
        fprintf(stderr, "loops_model: no table\n");
        exit(2);
    }
    // code_len is u14, and TRK admits 1 to 16,383, so the limit below is never under 1
    if (code_len < 1 || code_len > 16383) {
        fprintf(stderr, "loops_model: code_len %d is outside 1 to 16,383\n", code_len);
        exit(2);
    }
    const bool first_of_gen = flags & 1, truncated = flags & 2, wiped = flags & 8,
               first_of_task = flags & 16;
    State &s = states[channel];
    const bool reseed = first_of_task || !s.valid || s.task != uint8_t(task);
    if (reseed) {
        s = State();
        s.freq = int64_t(uint64_t(uint32_t(carrier_freq)) << 32);
        s.code = int64_t(uint64_t(uint32_t(code_rate)) << 32);
        s.last_carrier = uint32_t(carrier_freq);
    }

    // discriminators
    int64_t prompt_in[2] = {p_i, p_q};
    int16_t prompt[2];
    normalize(prompt_in, 2, prompt);
    int64_t el_in[4] = {e_i, e_q, l_i, l_q};
    int16_t el[4];
    normalize(el_in, 4, el);
    int16_t pll, fll = 0, unused;
    int32_t mag_e, mag_l, unused_mag;
    vector(prompt[0], prompt[1], wiped, &pll, &unused_mag);
    vector(el[0], el[1], false, &unused, &mag_e);
    vector(el[2], el[3], false, &unused, &mag_l);
    if (s.history_valid && !first_of_gen) {
        int64_t dot = int64_t(prompt[0]) * s.history_i + int64_t(prompt[1]) * s.history_q;
        int64_t cross = int64_t(prompt[1]) * s.history_i - int64_t(prompt[0]) * s.history_q;
        int64_t pair_in[2] = {dot, cross};
        int16_t pair[2];
        normalize(pair_in, 2, pair);
        vector(pair[0], pair[1], wiped, &fll, &unused_mag);
    }
    int16_t dll = divide(mag_e, mag_l);
    if (truncated) pll = fll = dll = 0;

    // gains
    const Gains g = loop_gains(pll_bw, fll_bw, dll_bw, uint32_t(samples), uint32_t(next_samples),
                               early_spacing, uint32_t(code_rate), modulation);

    // part of the rate that the samples cut off a truncated interval would have added
    const uint32_t epoch = uint32_t(epoch_time) & 0xffffff;
    const uint32_t cut = (epoch - s.last_epoch) & 0xffffff;
    uint32_t missing = 0;
    if (truncated && !reseed && cut > 0 && cut < uint32_t(samples)) missing = uint32_t(samples) - cut;

    // filter
    // the rate is rescaled to the next interval, and F advances by the mean of both rates
    const int64_t rate = add(add(s.rate, term(pll, g.g3)), term(fll, g.h2));
    const int64_t rescaled = scale_state(rate, g.a);
    const int64_t mean = int64_t((__int128(rate) + __int128(rescaled)) >> 1);
    s.freq = add(add(add(s.freq, term(pll, g.g2)), term(fll, g.h1)), mean);
    if (missing > 0)
        s.freq = int64_t(uint64_t(s.freq) -
                         uint64_t(scale_state(rate, interval_ratio(missing, uint32_t(samples)))));
    s.rate = rescaled;
    uint32_t wc = uint32_t(uint64_t(add(s.freq, term(pll, g.g1))) >> 32);
    int32_t dw = int32_t(wc - s.last_carrier);
    int64_t aid = int64_t(dw) * int64_t(uint32_t(ratio));
    const int64_t wmax = std::min<int64_t>(0x7fffffff, int64_t(code_len) << 22);
    const CodeUpdate code = code_update(s.code, term(dll, g.k1), term(dll, g.k2), aid, wmax);
    s.code = code.state;
    const int64_t wr = code.word;

    s.last_carrier = wc;
    s.last_epoch = epoch;
    s.history_i = prompt[0];
    s.history_q = prompt[1];
    s.history_valid = true;
    s.task = uint8_t(task);
    s.valid = true;

    *carrier_word = int(wc);
    *code_word = int(uint32_t(wr));
    *pll_error = pll;
    *fll_error = fll;
    *dll_error = dll;
    return 1;
}
}
