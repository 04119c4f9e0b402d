// =============================================================================
// loop_model.cpp : loop processor reference model and signal harness
// =============================================================================

#include <svdpi.h>

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

typedef __int128 i128;
typedef unsigned __int128 u128;

// -----------------------------------------------------------------------------
// Bit-exact model
// -----------------------------------------------------------------------------
namespace {

const int64_t ANGLE[16] = {131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
                           652,    326,   163,   81,    41,    20,    10,   5};
const uint64_t G_PLL2 = 129786134, G_PLL3 = 87682156, G_FOUR = 275146605;
const uint64_t C_A2 = 1518270939, C_A3 = 1181116006, C_B3 = 2576980378u, C_ONE = 1073741824;
const uint64_t MAX32 = 0xFFFFFFFFull;
const uint64_t MAX48 = (1ull << 48) - 1;

enum { EV_DUMP = 0, EV_DATA_DUMP = 1, EV_TICK = 2 };
enum { OP_CONFIGURE = 1, OP_START = 2, OP_STOP = 3, OP_NCO_WRITE = 4 };

int64_t sext(uint64_t v, int bits) {
    uint64_t m = 1ull << (bits - 1);
    v &= (bits == 64) ? ~0ull : ((1ull << bits) - 1);
    return (int64_t)((v ^ m) - m);
}

int64_t rnd(i128 v, int s) { return (int64_t)((v + ((i128)1 << (s - 1))) >> s); }

uint64_t mulsh(uint64_t a, uint64_t b, int s) {
    u128 p = (u128)a * b;
    if (s > 0) p = (p + ((u128)1 << (s - 1))) >> s;
    return p > MAX32 ? MAX32 : (uint64_t)p;
}

int bitlen(uint64_t m) {
    int n = 0;
    while (m) {
        n++;
        m >>= 1;
    }
    return n;
}

int norm_shift(uint64_t m) { return std::max(0, bitlen(m) - 22); }

uint64_t absv(int64_t v) { return v < 0 ? (uint64_t)(-(i128)v) : (uint64_t)v; }

void cordic(int64_t x, int64_t y, bool four, int *angle, int64_t *mag) {
    int64_t z0 = 0, z = 0;
    if (x < 0) {
        x = -x;
        y = -y;
        z0 = four ? (1 << 19) : 0;
    }
    for (int i = 0; i < 16; i++) {
        int64_t xs = x >> i, ys = y >> i;
        if (y >= 0) {
            x += ys;
            y -= xs;
            z += ANGLE[i];
        } else {
            x -= ys;
            y += xs;
            z -= ANGLE[i];
        }
    }
    int64_t a = z0 + z + 8;
    *angle = (int)sext((uint64_t)(a >> 4), 16);
    *mag = x;
}

struct Cfg {
    int pair, boc_en, boc_ratio, integ, data_integ, d1, s0, s1;
    int pll_bw_pull, pll_bw, fll_bw_pull, fll_bw_aid, dll_bw_pull, dll_bw;
    int pll3, dll2, pilot, no_sync, lock_use, bj_en, track_acc, bj_limit;
    uint32_t nc, aid_scale;
    int tc, fll_len, pll_len;
};

struct St {
    int session, gen, stage, updates, coef_valid;
    uint64_t k[7];  // kp1 kp2 kp3 kf1 kf2 kd1 kd2
    int64_t acc, vel, vel_c;
    uint32_t carr_seed, code_seed, carr_last, code_last;
    int ref_valid;
    int64_t ref_i, ref_q;
    int wait_align, group;
    int64_t sums[12];
    int bj;
    int spow_valid, spow_ref;
    int64_t spow;
    int half_check, half_skip;
};

struct Result {
    int emit, apply;
    uint32_t carr_rate, code_rate, code_step;
    int sec0, sec1, int0, int1;
    int coef_calc, sync, jump, align, half;
};

struct Channel {
    bool active = false;
    Cfg cfg{};
    St st{};
};

std::vector<Channel> chans(128);

uint32_t word(const svBitVecVal *sh, int w) { return sh[w]; }

void coefficients(const Cfg &c, St &s) {
    int acc = (s.stage < 2) ? 1 : c.track_acc;
    uint64_t p = (uint64_t)(c.integ * acc) & 0x3FF;
    uint32_t n = (uint32_t)(p * c.nc);
    int bw[3];
    uint64_t g[3];
    switch (s.stage) {
        case 0: bw[0] = 0; bw[1] = c.fll_bw_pull; bw[2] = c.dll_bw_pull; break;
        case 1: bw[0] = c.pll_bw_pull; bw[1] = c.fll_bw_aid; bw[2] = c.dll_bw_pull; break;
        case 2: bw[0] = c.pll_bw; bw[1] = c.fll_bw_aid; bw[2] = c.dll_bw; break;
        default: bw[0] = c.pll_bw; bw[1] = 0; bw[2] = c.dll_bw; break;
    }
    g[0] = c.pll3 ? G_PLL3 : G_PLL2;
    g[1] = c.pll3 ? G_PLL2 : G_FOUR;
    g[2] = c.dll2 ? G_PLL2 : G_FOUR;
    uint64_t x[3], x2[3];
    for (int l = 0; l < 3; l++) {
        uint64_t bt = mulsh(mulsh((uint64_t)bw[l], (uint64_t)c.tc, 0), p, 0);
        x[l] = mulsh(bt, g[l], 24);
        x2[l] = mulsh(x[l], x[l], 30);
    }
    uint64_t x3 = mulsh(x2[0], x[0], 30);
    uint64_t cc[7] = {c.pll3 ? C_B3 : C_A2, c.pll3 ? C_A3 : C_ONE, c.pll3 ? C_ONE : 0,
                      c.pll3 ? C_A2 : C_ONE, c.pll3 ? C_ONE : 0, c.dll2 ? C_A2 : C_ONE,
                      c.dll2 ? C_ONE : 0};
    uint64_t xn[7] = {x[0], x2[0], x3, x[1], x2[1], x[2], x2[2]};
    for (int k = 0; k < 7; k++) {
        uint64_t cx = mulsh(cc[k], xn[k], 30);
        if (cx == 0) {
            s.k[k] = 0;
        } else {
            u128 dividend = (u128)cx << 26;
            if ((dividend >> 48) >= n) s.k[k] = MAX48;
            else s.k[k] = (uint64_t)(dividend / n);
        }
    }
}

uint64_t umod(uint64_t a, uint64_t b) { return b == 0 ? 0 : a % b; }

void reseed(St &s, uint32_t carr, uint32_t code) {
    s.carr_seed = s.carr_last = carr;
    s.code_seed = s.code_last = code;
    s.acc = s.vel = s.vel_c = 0;
    s.ref_valid = 0;
    s.ref_i = s.ref_q = 0;
    s.wait_align = 1;
    s.group = 0;
    for (auto &v : s.sums) v = 0;
    s.bj = 0;
    s.spow_valid = 0;
    s.half_skip = 0;
}

}  // namespace

// -----------------------------------------------------------------------------
// DPI: model
// -----------------------------------------------------------------------------
extern "C" void model_reset() {
    for (auto &c : chans) c = Channel();
}

extern "C" void model_chctl(int op, int ch, int session, int gen, const svBitVecVal *sh) {
    Channel &c = chans[ch];
    switch (op) {
        case OP_CONFIGURE: {
            Cfg &f = c.cfg;
            uint32_t w0 = word(sh, 0), w1 = word(sh, 1);
            f.pair = (w0 >> 2) & 1;
            f.boc_en = (w0 >> 5) & 1;
            f.boc_ratio = (w0 >> 7) & 31;
            f.integ = (w1 >> 16) & 31;
            f.data_integ = (w1 >> 24) & 31;
            f.d1 = word(sh, 2) & 0x7FF;
            f.s0 = (word(sh, 10) >> 16) & 0x7FF;
            f.s1 = (word(sh, 11) >> 16) & 0x7FF;
            f.pll_bw_pull = word(sh, 21) & 0xFFFF;
            f.pll_bw = word(sh, 21) >> 16;
            f.fll_bw_pull = word(sh, 22) & 0xFFFF;
            f.fll_bw_aid = word(sh, 22) >> 16;
            f.dll_bw_pull = word(sh, 23) & 0xFFFF;
            f.dll_bw = word(sh, 23) >> 16;
            uint32_t m = word(sh, 24);
            f.pll3 = m & 1;
            f.dll2 = (m >> 1) & 1;
            f.pilot = (m >> 2) & 1;
            f.no_sync = (m >> 3) & 1;
            f.lock_use = (m >> 4) & 1;
            f.bj_en = (m >> 5) & 1;
            f.track_acc = (m >> 8) & 31;
            f.bj_limit = (m >> 16) & 255;
            f.nc = word(sh, 25) & 0xFFFFFF;
            f.aid_scale = word(sh, 26);
            f.tc = word(sh, 27) & 0x3FFF;
            f.fll_len = (word(sh, 27) >> 16) & 255;
            f.pll_len = (word(sh, 27) >> 24) & 255;
            break;
        }
        case OP_START: {
            c.active = true;
            c.st = St();
            c.st.session = session;
            c.st.gen = gen;
            reseed(c.st, word(sh, 12), word(sh, 14));
            break;
        }
        case OP_STOP: c.active = false; break;
        case OP_NCO_WRITE:
            c.st.gen = gen;
            reseed(c.st, word(sh, 12), word(sh, 14));
            break;
        default: break;
    }
}

// sums: VE, E, P, L, VL, AUX as I then Q, 32-bit each
extern "C" void model_dump(int kind, int ch, int session, int gen, int partial, long long sidx,
                           int sec_idx0,
                           const svBitVecVal *sums, int pll_lock, int bit_sync, int sec_sync,
                           int sync_valid, int sync_delta, int lol_new, int *emit, int *apply,
                           int *carr_rate, int *code_rate, int *code_step, int *sec0, int *sec1,
                           int *int0, int *int1, int *sync, int *half_step, int *flags) {
    Result r{};
    *emit = 0;
    *flags = 0;
    *apply = *carr_rate = *code_rate = *code_step = *sec0 = *sec1 = *int0 = *int1 = 0;
    *sync = *half_step = 0;
    if (kind != EV_DUMP) return;
    *emit = 1;
    Channel &c = chans[ch];
    St &s = c.st;
    const Cfg &f = c.cfg;
    if (!(c.active && session == s.session && gen == s.gen)) return;

    if (!s.coef_valid) {
        coefficients(f, s);
        s.coef_valid = 1;
        r.coef_calc = 1;
    }

    bool tracking = s.stage >= 2;
    int acc_n = tracking ? f.track_acc : 1;
    bool update = false;
    int64_t taps[12];
    int64_t dsum[12];
    for (int k = 0; k < 12; k++) dsum[k] = (int32_t)sums[k];

    if (partial) {
        s.wait_align = 1;
        s.ref_valid = 0;
        s.spow_valid = 0;
        s.group = 0;
        for (auto &v : s.sums) v = 0;
    } else if (!tracking) {
        for (int k = 0; k < 12; k++) taps[k] = dsum[k];
        update = true;
    } else if (s.wait_align) {
        r.align = 1;
        uint64_t ma = (uint64_t)((f.integ * acc_n) & 0x3FF);
        if (umod((uint64_t)sec_idx0, ma) == 0) {
            s.wait_align = 0;
            s.group = 0;
            for (auto &v : s.sums) v = 0;
        }
    } else {
        int64_t gs[12];
        for (int k = 0; k < 12; k++) gs[k] = sext((uint64_t)(s.sums[k] + dsum[k]), 40);
        if (((s.group + 1) & 31) >= f.track_acc) {
            for (int k = 0; k < 12; k++) taps[k] = gs[k];
            update = true;
            for (auto &v : s.sums) v = 0;
            s.group = 0;
        } else {
            for (int k = 0; k < 12; k++) s.sums[k] = gs[k];
            s.group++;
        }
    }

    bool jump = false;
    bool half = false, skip = false;
    uint32_t step = 0;
    if (update) {
        // Normalization, taps in VE E P L VL AUX order
        uint64_t m = 0;
        for (int k = 0; k < 12; k++) m |= absv(taps[k]);
        int sh = norm_shift(m);
        int64_t nv[12];
        for (int k = 0; k < 12; k++) nv[k] = taps[k] >> sh;
        bool four = (f.pair || f.pilot) && tracking;
        int ep, a;
        int64_t mp, mve, mvl;
        // The half-cycle check takes the two-quadrant phase, and a negative
        // prompt then steps the carrier by half a cycle
        half = s.half_check && nv[4] < 0;
        skip = s.half_skip;
        cordic(nv[4], nv[5], four && !s.half_check, &ep, &mp);
        if (skip) ep = 0;
        s.half_skip = half;
        s.half_check = 0;
        cordic(nv[0], nv[1], false, &a, &mve);
        cordic(nv[8], nv[9], false, &a, &mvl);
        int ef = 0;
        if (s.ref_valid) {
            int64_t cross = s.ref_i * nv[5] - s.ref_q * nv[4];
            int64_t dot = s.ref_i * nv[4] + s.ref_q * nv[5];
            int fs = norm_shift(absv(cross) | absv(dot));
            int64_t mg;
            cordic(dot >> fs, cross >> fs, four, &ef, &mg);
        }
        // DLL: early-minus-late power over the smoothed prompt signal power
        auto pw = [&](int t) { return nv[2 * t] * nv[2 * t] + nv[2 * t + 1] * nv[2 * t + 1]; };
        const int64_t x = pw(2) - pw(5);
        const int64_t lim = (1ll << 47) - 1;
        if (!s.spow_valid) {
            s.spow = x;
        } else {
            int64_t sc;
            if (s.spow_ref > sh) {
                const i128 w = (i128)s.spow << (2 * (s.spow_ref - sh));
                sc = w > lim ? lim : (w < -lim ? -lim : (int64_t)w);
            } else {
                sc = s.spow >> (2 * (sh - s.spow_ref));
            }
            s.spow = sc + ((x - sc) >> 5);
        }
        s.spow_valid = 1;
        s.spow_ref = sh;
        const int64_t n = pw(1) - pw(3);
        const int64_t dd = s.spow > 0 ? rnd((i128)s.spow * ((1024 - f.d1) & 0x7FF), 10) : 0;
        int ec = 0;
        if (s.spow > 0 && dd > 0) {
            u128 q = ((u128)absv(n) << 14) / (u128)dd;
            if (q > 131071) q = 131071;
            ec = n < 0 ? -(int)q : (int)q;
        }
        // Bump-jump
        if (f.bj_en && f.boc_en && tracking) {
            int nx;
            if (mve > mp && mve >= mvl) nx = s.bj + 1;
            else if (mvl > mp) nx = s.bj - 1;
            else if (s.bj > 0) nx = s.bj - 1;
            else if (s.bj < 0) nx = s.bj + 1;
            else nx = s.bj;
            nx = (int)sext((uint64_t)nx, 9);
            s.bj = nx;
            int lim = (int)sext((uint64_t)f.bj_limit, 9);
            int nlim = (int)sext((uint64_t)(-lim), 9);
            bool up = nx == lim, down = !up && nx == nlim;
            if (up || down) {
                uint64_t j = f.boc_ratio ? ((1ull << 32) / (uint64_t)f.boc_ratio) : ~0ull;
                if (j > 0x7FFFFFFFull) j = 0x7FFFFFFFull;
                step = up ? (uint32_t)j : (uint32_t)(-(int64_t)j);
                jump = true;
                s.bj = 0;
            }
        }
        // Filters
        int e[7] = {ep, ep, ep, ef, ef, ec, ec};  // ec is 18 bits
        int64_t t[7];
        for (int k = 0; k < 7; k++) t[k] = sext((uint64_t)rnd((i128)s.k[k] * e[k], 24), 48);
        s.acc = sext((uint64_t)(s.acc + t[2] + t[4]), 48);
        s.vel = sext((uint64_t)(s.vel + s.acc + t[1] + t[3]), 48);
        int64_t out = sext((uint64_t)(s.vel + t[0]), 48);
        s.vel_c = sext((uint64_t)(s.vel_c + t[6]), 48);
        int64_t out_c = sext((uint64_t)(s.vel_c + t[5]), 48);
        int64_t dc = sext((uint64_t)rnd(out, 16), 32);
        s.carr_last = (uint32_t)(s.carr_seed + (uint32_t)dc);
        int64_t aid = rnd((i128)f.aid_scale * dc, 32);
        int64_t cr = (int64_t)s.code_seed + aid + rnd(out_c, 16);
        int64_t j = (int64_t)(int32_t)step >> 10;
        int64_t lo = std::max<int64_t>(0, -j), hi = (int64_t)MAX32 - std::max<int64_t>(0, j);
        cr = std::min(hi, std::max(lo, cr));
        s.code_last = (uint32_t)cr;
        s.ref_valid = !half && !skip;
        s.ref_i = nv[4];
        s.ref_q = nv[5];
    }

    if (sync_valid) {
        r.sec0 = (int)umod((uint64_t)sync_delta, (uint64_t)f.s0);
        r.sec1 = f.pair ? (int)umod((uint64_t)sync_delta, (uint64_t)f.s1) : 0;
        r.int0 = (int)umod((uint64_t)sync_delta, (uint64_t)f.integ);
        r.int1 = f.pair ? (int)umod((uint64_t)sync_delta, (uint64_t)f.data_integ) : 0;
    }

    if (half) r.half = 1;

    if (lol_new && s.stage != 0) {
        s.half_check = 0;
        s.stage = 1;
        s.updates = 0;
        s.coef_valid = 0;
        s.ref_valid = 0;
        s.spow_valid = 0;
        s.wait_align = 1;
        s.group = 0;
        for (auto &v : s.sums) v = 0;
    } else if (update) {
        int inc = s.updates == 255 ? 255 : s.updates + 1;
        s.updates = inc;
        int next = s.stage;
        switch (s.stage) {
            case 0: if (inc >= f.fll_len) next = 1; break;
            case 1:
                if (inc >= f.pll_len && (f.no_sync || bit_sync || sec_sync))
                    next = f.lock_use ? 2 : 3;
                break;
            case 2: if (pll_lock) next = 3; break;
            default: break;
        }
        if (next != s.stage) {
            s.half_check = s.stage == 1 && (f.pair || f.pilot);
            s.stage = next;
            s.updates = 0;
            s.coef_valid = 0;
            s.ref_valid = 0;
            s.spow_valid = 0;
            s.wait_align = 1;
            s.group = 0;
            for (auto &v : s.sums) v = 0;
        }
    }

    if (sync_valid) {
        s.wait_align = 1;
        s.group = 0;
        for (auto &v : s.sums) v = 0;
    }

    if (update || sync_valid || jump) {
        *apply = 1;
        *sync = sync_valid ? 1 : 0;
        *half_step = half ? 1 : 0;
        *carr_rate = (int)s.carr_last;
        *code_rate = (int)s.code_last;
        *code_step = (int)step;
        *sec0 = r.sec0;
        *sec1 = r.sec1;
        *int0 = r.int0;
        *int1 = r.int1;
    }
    *flags = r.coef_calc | (sync_valid ? 2 : 0) | (jump ? 4 : 0) | (r.align ? 8 : 0) |
             (update ? 16 : 0) | (r.half ? 32 : 0);
}

extern "C" int model_stage(int ch) { return chans[ch].st.stage; }

// -----------------------------------------------------------------------------
// Closed-loop signal harness (double precision)
// -----------------------------------------------------------------------------
namespace {

struct Signal {
    std::mt19937_64 rng;
    std::mt19937_64 aux_rng;
    std::normal_distribution<double> gauss{0.0, 1.0};
    std::normal_distribution<double> aux_gauss{0.0, 1.0};
    double fs = 4.092e6;        // stream samples per second
    double chip_rate = 1.023e6;
    double t_dump = 1e-3;       // one code period
    int n_dump = 4092;
    double cn0 = 3162.28;       // 35 dB-Hz
    double sigma = 2000.0;      // noise per component and dump
    double amp = 0.0;
    double d1 = 0.5, d2 = 1.0;  // tap offsets, chips
    double f_dopp = 1000.0;     // Hz at t = 0
    double f_rate = 2.0;        // Hz/s
    double t = 0.0;
    double theta = 0.0;         // true carrier phase, cycles
    double code_true = 0.0;     // true code phase, chips
    double phi = 0.0;           // replica carrier phase, cycles
    double code_nco = 0.0;      // replica code phase, chips
    uint32_t carr_rate = 0, code_rate = 0;
    int32_t code_step = 0;
    int bit = 1;
    bool pilot = false;         // no data bits
    int dump = 0;
    double chol[5][5];
    // measurements
    double last_err = 0.0, last_code_err = 0.0, last_freq_err = 0.0, last_err_full = 0.0;
} sig;

double rate_to_hz(uint32_t r) { return (double)(int32_t)r * sig.fs / 4294967296.0; }

double tri(double x) { return std::max(0.0, 1.0 - std::fabs(x)); }

}  // namespace

extern "C" void sig_init(int seed, double f_err, double code_err) {
    sig = Signal();
    sig.rng.seed((uint64_t)seed);
    sig.aux_rng.seed((uint64_t)seed ^ 0x5A5A5A5Aull);
    sig.amp = sig.sigma * std::sqrt(2.0 * sig.cn0 * sig.t_dump);
    sig.code_true = code_err;
    // Correlated tap noise: offsets VE E P L VL
    double off[5] = {sig.d2, sig.d1, 0.0, -sig.d1, -sig.d2};
    double cov[5][5];
    for (int i = 0; i < 5; i++)
        for (int j = 0; j < 5; j++) cov[i][j] = tri(off[i] - off[j]);
    for (int i = 0; i < 5; i++)
        for (int j = 0; j < 5; j++) sig.chol[i][j] = 0.0;
    for (int i = 0; i < 5; i++) {
        for (int j = 0; j <= i; j++) {
            double s = cov[i][j];
            for (int k = 0; k < j; k++) s -= sig.chol[i][k] * sig.chol[j][k];
            if (i == j) sig.chol[i][i] = std::sqrt(std::max(s, 1e-12));
            else sig.chol[i][j] = s / sig.chol[j][j];
        }
    }
    double f0 = sig.f_dopp - f_err;
    sig.carr_rate = (uint32_t)(int32_t)std::llround(f0 / sig.fs * 4294967296.0);
    double code_hz = sig.chip_rate + f0 / 1540.0;
    sig.code_rate = (uint32_t)std::llround(code_hz / sig.fs * 4294967296.0);
}

extern "C" int sig_carr_rate() { return (int)sig.carr_rate; }
extern "C" int sig_code_rate() { return (int)sig.code_rate; }

// One dump over the next n_dump samples with the replica rates in force
extern "C" void sig_dump(svBitVecVal *sums) {
    double T = sig.t_dump;
    double f_true = sig.f_dopp + sig.f_rate * (sig.t + T / 2);
    double f_rep = rate_to_hz(sig.carr_rate);
    double code_rep_hz = (double)sig.code_rate * sig.fs / 4294967296.0;
    double step_chips = (double)sig.code_step / 4294967296.0;
    // phase error at start and mean frequency error
    double e0 = sig.theta - sig.phi;
    double df = f_true - f_rep;
    double e_mid = e0 + df * T / 2;
    double att = std::fabs(df * T) < 1e-9 ? 1.0 : std::sin(M_PI * df * T) / (M_PI * df * T);
    double tau = sig.code_true - (sig.code_nco + step_chips / 2);
    if (sig.dump % 20 == 0) sig.bit = (sig.rng() & 1) ? 1 : -1;
    if (sig.pilot) sig.bit = 1;
    double a = sig.amp * att * sig.bit;
    double off[5] = {sig.d2, sig.d1, 0.0, -sig.d1, -sig.d2};
    double ni[5], nq[5], wi[5], wq[5];
    for (int k = 0; k < 5; k++) {
        wi[k] = sig.gauss(sig.rng);
        wq[k] = sig.gauss(sig.rng);
    }
    for (int i = 0; i < 5; i++) {
        ni[i] = nq[i] = 0.0;
        for (int k = 0; k <= i; k++) {
            ni[i] += sig.chol[i][k] * wi[k];
            nq[i] += sig.chol[i][k] * wq[k];
        }
    }
    for (int k = 0; k < 5; k++) {
        double r = tri(off[k] - tau);
        double vi = a * r * std::cos(2 * M_PI * e_mid) + sig.sigma * ni[k];
        double vq = a * r * std::sin(2 * M_PI * e_mid) + sig.sigma * nq[k];
        sums[2 * k] = (uint32_t)(int32_t)std::llround(vi);
        sums[2 * k + 1] = (uint32_t)(int32_t)std::llround(vq);
    }
    // noise tap: the scrambled replica sees no signal
    sums[10] = (uint32_t)(int32_t)std::llround(sig.sigma * sig.aux_gauss(sig.aux_rng));
    sums[11] = (uint32_t)(int32_t)std::llround(sig.sigma * sig.aux_gauss(sig.aux_rng));
    // record errors at the dump centre
    double w = e_mid - std::floor(e_mid + 0.5);           // wrap to +-0.5 cycle
    double w2 = w - 0.5 * std::floor(w / 0.5 + 0.5);      // Costas ambiguity, +-0.25
    sig.last_err = w2;
    sig.last_err_full = w;
    sig.last_code_err = tau;
    sig.last_freq_err = df;
    // advance truth and replica
    sig.theta += sig.f_dopp * T + sig.f_rate * ((sig.t + T) * (sig.t + T) - sig.t * sig.t) / 2;
    double f_code_true = sig.chip_rate + f_true / 1540.0;
    sig.code_true += f_code_true * T;
    sig.phi += f_rep * T;
    sig.code_nco += code_rep_hz * T + step_chips;
    sig.code_step = 0;
    sig.t += T;
    sig.dump++;
}

// Changes of the signal during a run
extern "C" void sig_set_cn0(double dbhz) {
    sig.cn0 = std::pow(10.0, dbhz / 10.0);
    sig.amp = sig.sigma * std::sqrt(2.0 * sig.cn0 * sig.t_dump);
}

extern "C" void sig_freq_step(double hz) { sig.f_dopp += hz; }

extern "C" void sig_code_jump(double chips) { sig.code_true += chips; }

// Holds the code error of the next dump at a fixed value (open-loop tests)
extern "C" void sig_hold_code(double chips) {
    sig.code_true = sig.code_nco + (double)sig.code_step / 4294967296.0 / 2 + chips;
}

extern "C" void sig_set_rate(double hz_per_s) { sig.f_rate = hz_per_s; }

// A pilot without data bits, its carrier the given cycles ahead of the replica
extern "C" void sig_pilot(double phase) {
    sig.pilot = true;
    sig.theta += phase;
}

extern "C" void sig_apply(int carr_rate, int code_rate, int code_step) {
    sig.carr_rate = (uint32_t)carr_rate;
    sig.code_rate = (uint32_t)code_rate;
    sig.code_step = code_step;
}

// Half-cycle step of the replica carrier phase, as the scheduler applies it
extern "C" void sig_half_step() { sig.phi += 0.5; }

extern "C" double sig_phase_err() { return sig.last_err; }
extern "C" double sig_phase_full() { return sig.last_err_full; }
extern "C" double sig_code_err() { return sig.last_code_err; }
extern "C" double sig_freq_err() { return sig.last_freq_err; }
extern "C" double sig_cn0() { return sig.cn0; }
