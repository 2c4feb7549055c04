// Correlation array reference

#include <stdint.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define HALVES 2
#define WORD_SAMPLES 16
#define WORD_CHUNKS 8
#define SEARCH_WORDS 1024
#define REF_WORDS 512
#define LANES 16

enum fill_pattern {
    FILL_RANDOM,
    FILL_SMALL,
    FILL_EXTREME,
    FILL_ZERO,
    FILL_RAMP,
    FILL_SPARSE,
    FILL_PATTERNS
};

enum result_kind {
    RESULT_CORR,
    RESULT_ENERGY,
    RESULT_KERNEL_ENERGY
};

static int16_t search_mem[HALVES][SEARCH_WORDS * WORD_SAMPLES];
static int16_t ref_mem[HALVES][REF_WORDS * WORD_SAMPLES];
static uint64_t rng_state = 1;
static long long group_corr[LANES];
static long long group_energy[LANES];
static long long group_kernel_energy;

static uint32_t next_random(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (uint32_t)(rng_state >> 16);
}

static int16_t pattern_sample(int pattern, int position)
{
    uint32_t r = next_random();

    switch (pattern) {
    case FILL_SMALL:
        return (int16_t)((int)(r & 15) - 8);
    case FILL_EXTREME:
        return (r & 1) ? (int16_t)-32768 : (int16_t)32767;
    case FILL_ZERO:
        return 0;
    case FILL_RAMP:
        return (int16_t)((position * 37 + 11) & 0xffff);
    case FILL_SPARSE:
        return ((r & 7) == 0) ? (int16_t)(r >> 8) : 0;
    default:
        return (int16_t)(r >> 3);
    }
}

// Seed the sample generator
void corr_ref_init(int seed)
{
    rng_state = 0x9e3779b97f4a7c15ull ^ ((uint64_t)(uint32_t)seed << 20) ^ (uint32_t)seed;
    if (rng_state == 0)
        rng_state = 1;
    for (int i = 0; i < 16; i++)
        next_random();
}

// Fill one half of the search or reference buffer
void corr_ref_fill(int search, int half, int pattern)
{
    int samples = search ? SEARCH_WORDS * WORD_SAMPLES : REF_WORDS * WORD_SAMPLES;
    int16_t *mem = search ? search_mem[half & 1] : ref_mem[half & 1];

    pattern = pattern % FILL_PATTERNS;
    for (int i = 0; i < samples; i++)
        mem[i] = pattern_sample(pattern, i);
}

// Return one 256-bit word, sample i at bits 16i+15:16i
void corr_ref_word(int search, int half, int addr, svBitVecVal *word)
{
    int words = search ? SEARCH_WORDS : REF_WORDS;
    int16_t *mem = search ? search_mem[half & 1] : ref_mem[half & 1];
    int base = ((addr % words + words) % words) * WORD_SAMPLES;

    for (int k = 0; k < WORD_CHUNKS; k++) {
        uint32_t low = (uint16_t)mem[base + 2 * k];
        uint32_t high = (uint16_t)mem[base + 2 * k + 1];
        word[k] = low | (high << 16);
    }
}

static long long ref_sample(int half, int position)
{
    int samples = REF_WORDS * WORD_SAMPLES;
    return ref_mem[half & 1][((position % samples) + samples) % samples];
}

static long long search_sample(int half, int position)
{
    int samples = SEARCH_WORDS * WORD_SAMPLES;
    return search_mem[half & 1][((position % samples) + samples) % samples];
}

// Compute C and E of every lane of one group, and Ek of its kernel
void corr_ref_group(int half, int ref_word, int ref_offset, int ref_pitch, int ka, int kl,
                    int search_word, int search_offset, int search_pitch, int axial_from_lo,
                    int lateral_from_lo)
{
    int ref_base = ref_word * WORD_SAMPLES + ref_offset;
    int search_base = search_word * WORD_SAMPLES + search_offset + axial_from_lo;

    group_kernel_energy = 0;
    for (int n = 0; n < LANES; n++) {
        group_corr[n] = 0;
        group_energy[n] = 0;
    }

    for (int j = 0; j < kl; j++) {
        int ref_line = ref_base + j * ref_pitch * WORD_SAMPLES;
        int search_line = search_base + (lateral_from_lo + j) * search_pitch * WORD_SAMPLES;

        for (int i = 0; i < ka; i++) {
            long long k = ref_sample(half, ref_line + i);

            group_kernel_energy += k * k;
            for (int n = 0; n < LANES; n++) {
                long long w = search_sample(half, search_line + n + i);

                group_corr[n] += k * w;
                group_energy[n] += w * w;
            }
        }
    }
}

// Read back one value of the last group computed
long long corr_ref_result(int kind, int lane)
{
    if (kind == RESULT_KERNEL_ENERGY)
        return group_kernel_energy;
    if (lane < 0 || lane >= LANES)
        return 0;
    return kind == RESULT_CORR ? group_corr[lane] : group_energy[lane];
}

#ifdef __cplusplus
}
#endif
