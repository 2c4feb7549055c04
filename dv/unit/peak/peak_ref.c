// Peak search and normalization reference

#include <math.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_SA 64
#define MAX_SL 8
#define AXIAL_LAGS (2 * MAX_SA + 1)
#define LATERAL_LAGS (2 * MAX_SL + 1)
#define ENERGY_BITS 42
#define NCC_MAX 32767
#define NCC_MIN (-32768)
#define TABLE_FIRST 16
#define TABLE_LAST 63

typedef unsigned __int128 u128;
typedef __int128 s128;

enum scenario {
    SCENARIO_RANDOM,
    SCENARIO_SMOOTH,
    SCENARIO_ZERO_MIX,
    SCENARIO_NEGATIVE_ZERO,
    SCENARIO_TIES,
    SCENARIO_NEAR_TIES,
    SCENARIO_SATURATE,
    SCENARIO_EK_ZERO,
    SCENARIO_ALL_ZERO,
    SCENARIO_EXTREME,
    SCENARIO_TINY,
    SCENARIO_PLANTED,
    SCENARIO_GRADED,
    SCENARIO_ALL_NEAR,
    SCENARIO_C_ZERO,
    SCENARIO_COUNT
};

enum field {
    FIELD_LAG_A,
    FIELD_LAG_L,
    FIELD_NCC,
    FIELD_AX_MINUS,
    FIELD_AX_PLUS,
    FIELD_LAT_MINUS,
    FIELD_LAT_PLUS,
    FIELD_FIT_AX,
    FIELD_FIT_LAT,
    FIELD_ZERO,
    FIELD_EDGE,
    FIELD_COUNT
};

static uint64_t rng_state = 1;
static int a_lo, a_hi, l_lo, l_hi;
static long long corr[AXIAL_LAGS][LATERAL_LAGS];
static long long energy[AXIAL_LAGS][LATERAL_LAGS];
static long long kernel_energy;
static int expected[FIELD_COUNT];
static int graded_negative;
static int placed_other;
static int placed_a;
static int placed_l;

static uint64_t next_random(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
}

static uint64_t random_below(uint64_t limit)
{
    return limit ? next_random() % limit : 0;
}

static long long random_bits(int bits)
{
    if (bits <= 0)
        return 0;
    return (long long)(next_random() >> (64 - bits));
}

static long long random_magnitude(int max_bits)
{
    return random_bits((int)random_below((uint64_t)max_bits + 1));
}

static long long isqrt(u128 x)
{
    long long r = (long long)sqrt((double)x);

    while (r > 0 && (u128)r * (u128)r > x)
        r--;
    while ((u128)(r + 1) * (u128)(r + 1) <= x)
        r++;
    return r;
}

static long long corr_bound(long long ek, long long e)
{
    return isqrt((u128)ek * (u128)e);
}

static long long random_corr(long long ek, long long e, int divisor)
{
    long long bound = corr_bound(ek, e) / divisor;
    return (long long)random_below(2 * (uint64_t)bound + 1) - bound;
}

static long long *corr_at(int a, int l)
{
    return &corr[a + MAX_SA][l + MAX_SL];
}

static long long *energy_at(int a, int l)
{
    return &energy[a + MAX_SA][l + MAX_SL];
}

// Seed the generator
void peak_ref_init(int seed)
{
    rng_state = 0x2545f4914f6cdd1dull ^ ((uint64_t)(uint32_t)seed << 24) ^ (uint32_t)seed;
    if (rng_state == 0)
        rng_state = 1;
    for (int i = 0; i < 16; i++)
        next_random();
}

// Seed value of the reciprocal square root
int peak_ref_table(int index)
{
    return (int)floor(4194304.0 / sqrt((index + 0.5) / 64.0) + 0.5);
}

// NCC in Q1.15 by the specified reciprocal square root
int peak_ref_ncc(long long c, long long ek, long long e)
{
    u128 p = (u128)(uint64_t)ek * (u128)(uint64_t)e;
    int bits = 0;
    int q;
    uint64_t m;
    uint64_t y;
    int s;
    s128 value;

    if (p == 0)
        return 0;

    // Normalize to [2^22, 2^24)
    for (u128 t = p; t != 0; t >>= 1)
        bits++;
    q = bits + (bits & 1);
    m = (uint64_t)(q >= 24 ? p >> (q - 24) : p << (24 - q));

    // Seed and two Newton steps
    y = (uint64_t)peak_ref_table((int)(m >> 18));
    for (int step = 0; step < 2; step++) {
        uint64_t t1 = (y * y) >> 22;
        uint64_t t2 = (m * t1) >> 24;
        uint64_t t3 = 3 * (1ull << 22) - t2;
        y = (y * t3) >> 23;
    }

    // Scale, round and saturate
    s = q / 2 + 7;
    value = ((s128)c * (s128)y + ((s128)1 << (s - 1))) >> s;
    if (value > NCC_MAX)
        return NCC_MAX;
    if (value < NCC_MIN)
        return NCC_MIN;
    return (int)value;
}

// Compare |C|^2 E exactly in 192 bits
static int magnitude_compare(long long cx, long long ey, long long cy, long long ex)
{
    uint64_t ax = (uint64_t)(cx < 0 ? -cx : cx);
    uint64_t ay = (uint64_t)(cy < 0 ? -cy : cy);
    u128 sx = (u128)ax * ax;
    u128 sy = (u128)ay * ay;
    u128 x_low = (u128)(uint64_t)sx * (uint64_t)ey;
    u128 x_high = (u128)(uint64_t)(sx >> 64) * (uint64_t)ey + (x_low >> 64);
    u128 y_low = (u128)(uint64_t)sy * (uint64_t)ex;
    u128 y_high = (u128)(uint64_t)(sy >> 64) * (uint64_t)ex + (y_low >> 64);

    if (x_high != y_high)
        return x_high > y_high ? 1 : -1;
    if ((uint64_t)x_low != (uint64_t)y_low)
        return (uint64_t)x_low > (uint64_t)y_low ? 1 : -1;
    return 0;
}

static int sign_of(long long v)
{
    return (v > 0) - (v < 0);
}

// Compare the scores C|C|/E of two lags, zero energy scoring 0
int peak_ref_compare(long long cx, long long ex, long long cy, long long ey)
{
    int sx;
    int sy;
    int m;

    if (ex == 0 && ey == 0)
        return 0;
    if (ex == 0)
        return -sign_of(cy);
    if (ey == 0)
        return sign_of(cx);
    sx = sign_of(cx);
    sy = sign_of(cy);
    if (sx != sy)
        return sx > sy ? 1 : -1;
    if (sx == 0)
        return 0;
    m = magnitude_compare(cx, ey, cy, ex);
    return sx > 0 ? m : -m;
}

static void fill_random(int divisor)
{
    for (int a = a_lo; a <= a_hi; a++) {
        for (int l = l_lo; l <= l_hi; l++) {
            long long e = random_magnitude(ENERGY_BITS);
            *energy_at(a, l) = e;
            *corr_at(a, l) = random_corr(kernel_energy, e, divisor);
        }
    }
}

// Smooth correlation surface with its maximum near the planted lag
static void fill_smooth(int peak_a, int peak_l, double peak_ncc)
{
    double width_a = 1.0 + (double)random_below(40) / 10.0;
    double width_l = 0.7 + (double)random_below(20) / 10.0;
    long long base = random_bits(36) + 1;

    for (int a = a_lo; a <= a_hi; a++) {
        for (int l = l_lo; l <= l_hi; l++) {
            double da = (a - peak_a) / width_a;
            double dl = (l - peak_l) / width_l;
            double ncc = peak_ncc * exp(-(da * da + dl * dl)) - 0.3 * exp(-0.05 * (da * da));
            long long e = base + (long long)random_below((uint64_t)base / 8 + 1);
            long long bound = corr_bound(kernel_energy, e);
            long long c;

            if (a != peak_a || l != peak_l)
                ncc += ((double)random_below(2001) - 1000.0) * 1e-5;
            c = llround(ncc * sqrt((double)kernel_energy * (double)e));
            if (c > bound)
                c = bound;
            if (c < -bound)
                c = -bound;
            *energy_at(a, l) = e;
            *corr_at(a, l) = c;
        }
    }
}

// Score exactly Ek at one lag, the largest a consistent lag can reach
static void plant_bound(int a, int l)
{
    long long root = isqrt((u128)kernel_energy);
    long long t = 1 + (long long)random_below(3);

    if (root * root != kernel_energy || root * t * t > (1ll << ENERGY_BITS)) {
        *energy_at(a, l) = kernel_energy;
        *corr_at(a, l) = kernel_energy;
        return;
    }
    *energy_at(a, l) = root * root * t * t;
    *corr_at(a, l) = root * root * t;
}

static long long gcd(long long x, long long y)
{
    while (y != 0) {
        long long r = x % y;
        x = y;
        y = r;
    }
    return x;
}

static s128 modular_inverse(s128 value, s128 modulus)
{
    s128 t = 0;
    s128 new_t = 1;
    s128 r = modulus;
    s128 new_r = value % modulus;

    while (new_r != 0) {
        s128 quotient = r / new_r;
        s128 next = t - quotient * new_t;
        t = new_t;
        new_t = next;
        next = r - quotient * new_r;
        r = new_r;
        new_r = next;
    }
    if (t < 0)
        t += modulus;
    return t;
}

// Two lags whose products Cx^2 Ey and Cy^2 Ex differ by exactly one
static void plant_near_tie(int ax, int lx, int ay, int ly)
{
    long long cx;
    long long cy;
    long long ex;
    long long ey;
    int difference = (random_below(2) == 0) ? 1 : -1;

    do {
        cx = (1ll << 19) + random_bits(20);
        cy = (1ll << 19) + random_bits(20);
    } while (gcd(cx, cy) != 1);

    // Solve cx^2 ey - cy^2 ex = difference
    {
        s128 cx2 = (s128)cx * cx;
        s128 cy2 = (s128)cy * cy;
        s128 inverse = modular_inverse(cx2 % cy2, cy2);
        s128 ey_wide = ((difference > 0 ? inverse : cy2 - inverse) % cy2);
        s128 ex_wide;

        if (ey_wide == 0)
            ey_wide = cy2;
        ex_wide = (cx2 * ey_wide - difference) / cy2;
        ey = (long long)ey_wide;
        ex = (long long)ex_wide;
    }
    if (ex <= 0 || ey <= 0 || ex >= (1ll << ENERGY_BITS) || ey >= (1ll << ENERGY_BITS)) {
        ex = cx;
        ey = cy;
    }

    // Raise Ek so both lags stay consistent and score near the top
    {
        long long need_x = (long long)(((u128)cx * cx + ex - 1) / ex);
        long long need_y = (long long)(((u128)cy * cy + ey - 1) / ey);
        long long need = need_x > need_y ? need_x : need_y;
        if (need > kernel_energy)
            kernel_energy = need;
    }
    *corr_at(ax, lx) = cx;
    *energy_at(ax, lx) = ex;
    *corr_at(ay, ly) = cy;
    *energy_at(ay, ly) = ey;
}

// Two large lags whose scores differ by about 2^-shift of their size
static void plant_graded(int ax, int lx, int ay, int ly)
{
    int shift = 1 + (int)random_below(62);
    long long ex = (1ll << 40) + random_bits(41);
    long long cx;
    long long cy;
    long long ey;

    kernel_energy = (1ll << 41) + random_bits(40);
    graded_negative = random_below(4) == 0;
    cx = corr_bound(kernel_energy, ex) - random_bits(8);
    if (graded_negative)
        cx /= 2;
    cy = cx;
    ey = ex;
    if (random_below(2) == 0) {
        long long step = (ex >> shift) > 0 ? (ex >> shift) : 1;
        ey = random_below(2) ? ex + step : ex - step;
        if (ey >= (1ll << ENERGY_BITS))
            ey = ex - step;
    } else {
        long long step = (cx >> shift) > 0 ? (cx >> shift) : 1;
        cy = cx - step;
    }
    if (graded_negative) {
        cx = -cx;
        cy = -cy;
    }
    *corr_at(ax, lx) = cx;
    *energy_at(ax, lx) = ex;
    *corr_at(ay, ly) = cy;
    *energy_at(ay, ly) = ey;
}

// Place the second lag of the next near-tie or graded kernel
void peak_ref_place_other(int a, int l)
{
    placed_other = 1;
    placed_a = a;
    placed_l = l;
}

// Every lag scores within a few parts in 2^40 of the others
static void fill_all_near(void)
{
    double ratio = 0.5 + (double)random_below(400) / 1000.0;
    int negative = random_below(2) == 0;

    kernel_energy = (1ll << 41) + random_bits(40);
    for (int a = a_lo; a <= a_hi; a++) {
        for (int l = l_lo; l <= l_hi; l++) {
            long long e = (1ll << 40) + random_bits(40);
            long long c = llround(sqrt(ratio * (double)kernel_energy * (double)e));

            *energy_at(a, l) = e;
            *corr_at(a, l) = negative ? -c : c;
        }
    }
}

static void random_lag(int *a, int *l)
{
    *a = a_lo + (int)random_below((uint64_t)(a_hi - a_lo + 1));
    *l = l_lo + (int)random_below((uint64_t)(l_hi - l_lo + 1));
}

// Generate C, E and Ek for one kernel's legal rectangle
void peak_ref_kernel(int scenario, int lo_a, int hi_a, int lo_l, int hi_l, int peak_a, int peak_l)
{
    int lags = (hi_a - lo_a + 1) * (hi_l - lo_l + 1);
    int a;
    int l;

    a_lo = lo_a;
    a_hi = hi_a;
    l_lo = lo_l;
    l_hi = hi_l;
    for (int i = 0; i < AXIAL_LAGS; i++) {
        for (int j = 0; j < LATERAL_LAGS; j++) {
            corr[i][j] = 0;
            energy[i][j] = 0;
        }
    }
    kernel_energy = random_magnitude(ENERGY_BITS) + 1;

    switch (scenario) {
    case SCENARIO_RANDOM:
        fill_random(1);
        break;

    case SCENARIO_SMOOTH:
        fill_smooth(peak_a, peak_l, 0.5 + (double)random_below(450) / 1000.0);
        break;

    case SCENARIO_ZERO_MIX:
    case SCENARIO_NEGATIVE_ZERO: {
        int strip_a0 = a_lo + (int)random_below((uint64_t)(a_hi - a_lo + 1));
        int strip_a1 = strip_a0 + (int)random_below(20);
        int strip_l = l_lo + (int)random_below((uint64_t)(l_hi - l_lo + 1));

        fill_smooth(peak_a, peak_l, 0.9);
        for (a = a_lo; a <= a_hi; a++) {
            for (l = l_lo; l <= l_hi; l++) {
                int zero = (a >= strip_a0 && a <= strip_a1) || l == strip_l ||
                           random_below(8) == 0;
                if (scenario == SCENARIO_NEGATIVE_ZERO && *corr_at(a, l) > 0)
                    *corr_at(a, l) = -*corr_at(a, l);
                if (zero && !(scenario == SCENARIO_ZERO_MIX && a == peak_a && l == peak_l)) {
                    *corr_at(a, l) = 0;
                    *energy_at(a, l) = 0;
                }
            }
        }
        break;
    }

    case SCENARIO_TIES: {
        long long root = 1 + random_bits(20);
        long long scale = 1 + random_bits(18);
        int ties = 2 + (int)random_below(6);

        kernel_energy = root * root;
        fill_random(3);
        for (int i = 0; i < ties; i++) {
            long long k = 1 + (long long)random_below(3);
            random_lag(&a, &l);
            *corr_at(a, l) = root * scale * k;
            *energy_at(a, l) = scale * scale * k * k;
        }
        *corr_at(peak_a, peak_l) = root * scale;
        *energy_at(peak_a, peak_l) = scale * scale;
        if (random_below(3) == 0) {
            for (a = a_lo; a <= a_hi; a++) {
                for (l = l_lo; l <= l_hi; l++) {
                    long long c = *corr_at(a, l);
                    if (random_below(4) == 0) {
                        *corr_at(a, l) = 0;
                        *energy_at(a, l) = random_below(2) ? 0 : random_magnitude(ENERGY_BITS);
                    } else {
                        *corr_at(a, l) = c > 0 ? -c : c;
                    }
                }
            }
        }
        break;
    }

    case SCENARIO_GRADED:
    case SCENARIO_NEAR_TIES: {
        int other_a;
        int other_l;

        kernel_energy = 1;
        random_lag(&other_a, &other_l);
        if (lags > 1) {
            while (other_a == peak_a && other_l == peak_l)
                random_lag(&other_a, &other_l);
        }
        if (placed_other && placed_a >= a_lo && placed_a <= a_hi && placed_l >= l_lo &&
            placed_l <= l_hi && (placed_a != peak_a || placed_l != peak_l)) {
            other_a = placed_a;
            other_l = placed_l;
        }
        if (scenario == SCENARIO_GRADED)
            plant_graded(peak_a, peak_l, other_a, other_l);
        else
            plant_near_tie(peak_a, peak_l, other_a, other_l);
        for (a = a_lo; a <= a_hi; a++) {
            for (l = l_lo; l <= l_hi; l++) {
                if ((a == peak_a && l == peak_l) || (a == other_a && l == other_l))
                    continue;
                *energy_at(a, l) = random_magnitude(ENERGY_BITS);
                *corr_at(a, l) = random_corr(kernel_energy, *energy_at(a, l), 4);
                if (scenario == SCENARIO_GRADED && graded_negative) {
                    *energy_at(a, l) += 1;
                    *corr_at(a, l) = -corr_bound(kernel_energy, *energy_at(a, l));
                }
            }
        }
        break;
    }

    case SCENARIO_ALL_NEAR:
        fill_all_near();
        break;

    case SCENARIO_C_ZERO:
        for (a = a_lo; a <= a_hi; a++)
            for (l = l_lo; l <= l_hi; l++)
                *energy_at(a, l) = random_magnitude(ENERGY_BITS);
        break;

    case SCENARIO_SATURATE:
        kernel_energy = random_bits(ENERGY_BITS) + 1;
        fill_smooth(peak_a, peak_l, 0.8);
        *energy_at(peak_a, peak_l) = kernel_energy;
        *corr_at(peak_a, peak_l) = kernel_energy;
        break;

    case SCENARIO_EK_ZERO:
        kernel_energy = 0;
        for (a = a_lo; a <= a_hi; a++)
            for (l = l_lo; l <= l_hi; l++)
                *energy_at(a, l) = random_magnitude(ENERGY_BITS);
        break;

    case SCENARIO_ALL_ZERO:
        for (a = a_lo; a <= a_hi; a++)
            for (l = l_lo; l <= l_hi; l++)
                *energy_at(a, l) = random_below(2) ? 0 : random_magnitude(ENERGY_BITS);
        break;

    case SCENARIO_EXTREME:
        kernel_energy = (1ll << ENERGY_BITS) - 1 - random_bits(8);
        for (a = a_lo; a <= a_hi; a++) {
            for (l = l_lo; l <= l_hi; l++) {
                long long e = (1ll << ENERGY_BITS) - 1 - random_bits(30);
                long long bound = corr_bound(kernel_energy, e);
                long long c = bound - random_bits(random_below(2) ? 4 : 30);
                *energy_at(a, l) = e;
                *corr_at(a, l) = random_below(2) ? c : -bound;
            }
        }
        break;

    case SCENARIO_TINY:
        kernel_energy = 1 + random_bits(3);
        for (a = a_lo; a <= a_hi; a++) {
            for (l = l_lo; l <= l_hi; l++) {
                long long e = random_bits(3);
                *energy_at(a, l) = e;
                *corr_at(a, l) = random_corr(kernel_energy, e, 1);
            }
        }
        break;

    default:
        fill_random(2);
        plant_bound(peak_a, peak_l);
        break;
    }
    placed_other = 0;
}

long long peak_ref_corr(int a, int l)
{
    return *corr_at(a, l);
}

long long peak_ref_energy(int a, int l)
{
    return *energy_at(a, l);
}

long long peak_ref_kernel_energy(void)
{
    return kernel_energy;
}

// Expected peak result of the kernel generated last
void peak_ref_expect(int empty)
{
    int best_a = a_lo;
    int best_l = l_lo;
    int edge_a;
    int edge_l;

    for (int i = 0; i < FIELD_COUNT; i++)
        expected[i] = 0;
    if (empty) {
        expected[FIELD_EDGE] = 1;
        expected[FIELD_ZERO] = kernel_energy == 0;
        return;
    }
    if (kernel_energy == 0) {
        expected[FIELD_ZERO] = 1;
        return;
    }

    // Exact argmax, ties to the smaller a and then the smaller l
    for (int a = a_lo; a <= a_hi; a++) {
        for (int l = l_lo; l <= l_hi; l++) {
            if (peak_ref_compare(*corr_at(a, l), *energy_at(a, l), *corr_at(best_a, best_l),
                                 *energy_at(best_a, best_l)) > 0) {
                best_a = a;
                best_l = l;
            }
        }
    }

    edge_a = best_a == a_lo || best_a == a_hi;
    edge_l = best_l == l_lo || best_l == l_hi;
    expected[FIELD_LAG_A] = best_a;
    expected[FIELD_LAG_L] = best_l;
    expected[FIELD_NCC] = peak_ref_ncc(*corr_at(best_a, best_l), kernel_energy,
                                       *energy_at(best_a, best_l));
    expected[FIELD_FIT_AX] = !edge_a;
    expected[FIELD_FIT_LAT] = !edge_l;
    expected[FIELD_EDGE] = edge_a || edge_l;
    if (!edge_a) {
        expected[FIELD_AX_MINUS] = peak_ref_ncc(*corr_at(best_a - 1, best_l), kernel_energy,
                                                *energy_at(best_a - 1, best_l));
        expected[FIELD_AX_PLUS] = peak_ref_ncc(*corr_at(best_a + 1, best_l), kernel_energy,
                                               *energy_at(best_a + 1, best_l));
    }
    if (!edge_l) {
        expected[FIELD_LAT_MINUS] = peak_ref_ncc(*corr_at(best_a, best_l - 1), kernel_energy,
                                                 *energy_at(best_a, best_l - 1));
        expected[FIELD_LAT_PLUS] = peak_ref_ncc(*corr_at(best_a, best_l + 1), kernel_energy,
                                                *energy_at(best_a, best_l + 1));
    }
}

int peak_ref_field(int which)
{
    return (which >= 0 && which < FIELD_COUNT) ? expected[which] : 0;
}

#ifdef __cplusplus
}
#endif
