// Delay generator reference

#include <math.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Rounded root: the r with r^2 - r < N <= r^2 + r
static int64_t rounded_root(int64_t radicand)
{
    int64_t root = (int64_t)floor(sqrt((double)radicand) + 0.5);

    // Settle the root on r^2 - r < N <= r^2 + r
    while (root > 0 && root * root - root >= radicand) {
        root--;
    }
    while (root * root + root < radicand) {
        root++;
    }
    return root;
}

// Receive path in T/16, rx(n, d16) = round(sqrt(64 n^2 + d16^2))
int delay_ref_rx(int row, int offset)
{
    return (int)rounded_root(64 * (int64_t)row * row + (int64_t)offset * offset);
}

// Receive path in T/64, rx64(n, d16) = round(4 sqrt(N)), the rounded root of 16 N
int delay_ref_rx64(int row, int offset)
{
    return (int)rounded_root(16 * (64 * (int64_t)row * row + (int64_t)offset * offset));
}

// Apodization table index: 32 outside the aperture, otherwise floor(32 |d16| / a16)
int delay_ref_index(int offset, int aperture)
{
    int64_t dist = offset < 0 ? -(int64_t)offset : offset;

    if (dist >= aperture) {
        return 32;
    }
    return (int)((32 * dist) / aperture);
}

#ifdef __cplusplus
}
#endif
