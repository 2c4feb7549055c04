// Delay generator reference

#include <math.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Receive term rx(n, d16) = round(sqrt(64 n^2 + d16^2)), half up
int delay_ref_rx(int row, int offset)
{
    int64_t radicand = 64 * (int64_t)row * row + (int64_t)offset * offset;
    int64_t root = (int64_t)floor(sqrt((double)radicand) + 0.5);

    // Settle the root on r^2 - r < N <= r^2 + r
    while (root > 0 && root * root - root >= radicand) {
        root--;
    }
    while (root * root + root < radicand) {
        root++;
    }
    return (int)root;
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
