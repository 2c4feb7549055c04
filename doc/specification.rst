Specification
=============

This document defines every value the engine computes, exactly enough for a bit-exact reference model, and the streams between its units. Integer division below is written ``floor(x / y)``. ``>>>`` is an arithmetic shift right, which rounds toward minus infinity. ``sat(x, w)`` clamps x to the signed w-bit range.

Frames and levels
-----------------

A frame has L lines of N samples. Line x starts at byte ``base + x * stride``, and sample z of the line sits at byte offset ``z * 2`` (rf, little-endian signed 16 bits) or ``z`` (bmode, unsigned 8 bits).

Input samples
~~~~~~~~~~~~~

The rf build uses a sample as it is. The bmode build removes the local mean level of each envelope line, because log-compressed envelope is far from zero mean and its raw correlation scores every lag close to the peak. The job's mean window is ``M = 2^m`` samples, with m from 4 to 8. The line's envelope bytes ``e[z]`` are extended at both ends by repeating ``e[0]`` and ``e[N - 1]``, and the window of sample z is centred on it:

``S[z] = sum_{j = z - M/2 .. z + M/2 - 1} e[j]`` and ``s[z] = (128 * (M * e[z] - S[z]) + M / 2) >>> m``.

For M up to 128 this is exactly ``(M * e[z] - S[z]) * 2^(7 - m)``, and for M = 256 it rounds half up. The result is a signed 16-bit value between -32,640 and 32,640. The mean depends on the frame line alone, never on the tile that fetches it. Samples outside ``0 <= z < N`` are zero after conversion.

Decimation
~~~~~~~~~~

A level with decimation D = 2^d is made by d half-band stages, each of which filters and keeps every second output. The taps are

``h = [3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3]`` with a gain of 512.

One stage maps a sequence x to ``y[m] = sat(floor((sum_{k=0..10} h[k] * x[2m + k - 5] + 256) / 512), 16)``. The first stage's input is the line of input samples, zero outside the frame. Later stages take the previous stage's output as it is, over all integers m, with no masking at the frame edge. The level line is ``A_D[n]`` for ``0 <= n < N_D`` with ``N_D = floor((N + D - 1) / D)``. For D = 1 the level line is the input line. A level sample n depends on input samples ``D n - R_D`` to ``D n + R_D`` with ``R_D = 5 (D - 1)``.

The taps sum to the gain, so a stage passes a constant unchanged. Its response is one half at a quarter of its input rate and zero at half of it. A level at D therefore passes input content below about ``1 / (3 D)`` cycles per input sample within 1 dB, halves it at ``1 / (2 D)`` and attenuates it by 20 dB or more above about ``2 / (3 D)``. On RF whose band lies above ``1 / (2 D)`` the level has little of the echo to match.

Kernels at a level
~~~~~~~~~~~~~~~~~~

Kernel (iz, ix) has its full-rate centre at ``z = z0 + iz dz`` and line ``x = x0 + ix dx``. At a level with D = 2^d its centre is

``cz = min((z + floor(D / 2)) >> d, N_D - 1)`` and ``cx = x``.

The footprint runs axially from ``za0 = cz - floor(Ka / 2)`` to ``za1 = za0 + Ka - 1`` and laterally from ``xl0 = cx - floor(Kl / 2)`` to ``xl1 = xl0 + Kl - 1``. It is clipped to the level frame: ``za0c = max(za0, 0)``, ``za1c = min(za1, N_D - 1)``, ``xl0c = max(xl0, 0)``, ``xl1c = min(xl1, L - 1)``, giving ``Ka' = za1c - za0c + 1`` and ``Kl' = xl1c - xl0c + 1``.

Legal lags
~~~~~~~~~~

With search centre (ca, cl) the legal lags are ``a_lo <= a <= a_hi`` and ``l_lo <= l <= l_hi``:

- ``a_lo = max(-Sa, -(ca + za0c))`` and ``a_hi = min(Sa, N_D - 1 - za1c - ca)``;
- ``l_lo = max(-Sl, -(cl + xl0c))`` and ``l_hi = min(Sl, L - 1 - xl1c - cl)``.

The rectangle is empty when ``a_lo > a_hi`` or ``l_lo > l_hi``. The coarsest level's centres are (0, 0).

Correlation
-----------

For a legal lag (a, l), with A and B the level lines of the two frames:

- ``C(a, l) = sum_{j < Kl'} sum_{i < Ka'} A[xl0c + j][za0c + i] * B[xl0c + cl + l + j][za0c + ca + a + i]``;
- ``E(a, l) = sum_{j < Kl'} sum_{i < Ka'} B[xl0c + cl + l + j][za0c + ca + a + i]^2``;
- ``Ek = sum_{j < Kl'} sum_{i < Ka'} A[xl0c + j][za0c + i]^2``.

All three are exact integers (at most 44 bits for C and 42 bits for E and Ek) and are carried in 48 bits. Note that ``E = 0`` implies ``C = 0``.

Peak
~~~~

The peak is the legal lag with the largest score ``S = C |C| / E``, where a lag with E = 0 has score 0. Scores are compared exactly:

- two lags with E > 0 compare as ``Cx |Cx| Ey`` against ``Cy |Cy| Ex``;
- a lag with E = 0 compares against a lag y with E > 0 by the sign of ``Cy``, losing when ``Cy > 0``, winning when ``Cy < 0`` and tying when ``Cy = 0``;
- two lags with E = 0 tie.

Of tied lags the one with the smaller a wins, and of those the one with the smaller l.

The peak unit takes 4 lags a cycle, a group of 16 lags every 4 cycles, while no comparison is a near tie. A comparison is a near tie when its rounded products lie within the rounding bound of each other and at least one of them is inexact. A comparison with a zero operand, or whose operands fit the mantissa, is never a near tie, and neither is a comparison of two lags with equal C and equal E, which tie. A near tie holds the search for 8 cycles while the exact path settles it, plus one cycle for each further near tie present in the same cycle, which is settled in the same hold. When every comparison is a near tie the unit takes at most 3.1 cycles per lag on rows of several full groups (48 cycles for each group of 16 lags, with the rest of the margin for the start of each row). The worst case is a group of one lag in a row of one group, at most 18 cycles per lag, holds and row stalls included.

NCC
~~~

``ncc(C, Ek, E)`` gives a Q1.15 value. Let ``P = Ek * E``. When P = 0 the result is 0. Otherwise:

1. Let q be the bit length of P rounded up to an even number, so ``P = m 2^q`` with m in [1/4, 1). Form ``M = P >> (q - 24)`` when q >= 24, else ``M = P << (24 - q)``. M is a 24-bit integer in [2^22, 2^24).
2. Seed ``y = T[M >> 18]`` from a 48-entry table indexed 16 to 63, with ``T[i] = round(2^22 / sqrt((i + 0.5) / 64))`` (round half up). y is unsigned with 22 fractional bits.
3. Twice, compute with unsigned integers and truncation: ``t1 = (y * y) >> 22``, ``t2 = (M * t1) >> 24``, ``t3 = 3 * 2^22 - t2``, ``y = (y * t3) >> 23``.
4. With ``s = q / 2 + 7``, the result is ``sat((C * y + 2^(s - 1)) >>> s, 16)``.

The table values are listed in ``rtl/ill_ste_rsqrt_table.vh``, which ``scripts/rsqrt_table.py`` generates.

Kernel result
~~~~~~~~~~~~~

For a kernel with a non-empty rectangle and Ek > 0, with peak (a*, l*):

- the peak NCC is ``n0 = ncc(C(a*, l*), Ek, E(a*, l*))``;
- the axial axis is an edge when ``a* = a_lo`` or ``a* = a_hi``, and the lateral axis when ``l* = l_lo`` or ``l* = l_hi``. An axis with a single legal lag is therefore an edge;
- an axis that is not an edge is fitted from its two neighbours, ``ncc`` at (a* - 1, l*) and (a* + 1, l*) axially, and at (a*, l* - 1) and (a*, l* + 1) laterally. An edge axis has offset 0. Neighbours of an edge axis are never read;
- the edge flag is set when either axis is an edge.

A kernel with Ek = 0 and a non-empty rectangle reports NCC 0, the zero-energy flag, no edge flag and the centre as its displacement. A kernel with an empty rectangle reports NCC 0, the edge flag, the zero-energy flag when Ek = 0, and the centre. Its Ek is still formed, over its clipped footprint.

Sub-sample fit
~~~~~~~~~~~~~~

For one axis with NCC values ``n_minus``, ``n0`` and ``n_plus`` (Q1.15 integers), let ``den = n_minus - 2 n0 + n_plus`` and ``num = n_minus - n_plus``. When ``den >= 0`` the offset is 0. Otherwise ``q = floor((256 |num| + |den|) / (2 |den|))``, the offset is ``-q`` when ``num > 0`` and ``q`` otherwise, and it is then clamped to -127 to 128. The offset is in 1/256 of a level sample (or line), so it lies in (-0.5, 0.5].

The level displacement is ``u = (ca + a*) 256 + offset_a`` axially, in 1/256 level samples, and ``v = (cl + l*) 256 + offset_l`` laterally, in 1/256 lines. Kernels reported at the centre have ``u = 256 ca`` and ``v = 256 cl``.

Levels
------

A level after the first takes its centres from the previous level's field (u, v). Per component, the value at kernel (iz, ix) is the median (5th smallest) of the nine values at (iz + i, ix + j), i and j in -1 to 1, with indices clamped to the grid. With ``s = d_prev - d``, the centres are

``ca = (med_u + 2^(7 - s)) >>> (8 - s)`` and ``cl = (med_v + 128) >>> 8``.

Records
-------

The finest level's results form the records:

- axial displacement ``sat(u * D, 20)``, with D the finest level's decimation;
- lateral displacement ``sat(v, 14)``;
- peak NCC n0, or 0 as stated above;
- strain and the strain mask flag as below;
- the zero-energy and edge flags.

Strain
~~~~~~

For kernel iz of a grid column of nz kernels, the window runs from ``lo = max(0, iz - floor((W - 1) / 2))`` to ``hi = min(nz - 1, iz + ceil((W - 1) / 2))``. Kernels j of the window whose record NCC is at least the threshold (signed compare) enter the fit, with ``t = j - lo`` and U the record's axial displacement. With their count n and the sums ``St``, ``Stt``, ``SU`` and ``StU``:

- the strain is masked (value 0, mask flag set) when the kernel's own NCC is below the threshold or n < 3;
- otherwise ``num = 16 (n StU - St SU)`` and ``den = (n Stt - St^2) dz``, ``q = floor((2 |num| + den) / (2 den))``, the strain is ``q`` when ``num >= 0`` and ``-q`` otherwise, saturated to 11 bits.

The strain is the slope of the displacement over depth, 2^-12 per LSB, so a compression of 2% reads about -82.

Streams between units
---------------------

Every stream is a valid and ready pair with a payload laid out in ``rtl/ill_ste_defs.vh``, or in the family header ``rtl/ill_axi_defs.vh`` that it includes for the bus widths and the read descriptor. A transfer happens in a cycle where both are high. Valid never waits for ready, and a payload stays unchanged while valid is high and ready low.

.. list-table::
   :header-rows: 1

   * - Stream
     - From, to
     - Payload
   * - Job
     - registers, sequencer
     - ``ILL_JOB_*``, the oldest queued job. The sequencer returns ``job_done`` with outcome, error and counters when it completes
   * - Read descriptor
     - sequencer, DMA
     - ``ILL_RDD_*``: byte address of the first line's first sample, stride, bytes per line, lines. A line holds at most 16,384 bytes
   * - Fill descriptor
     - sequencer, pyramid filter
     - ``ILL_FILL_*``, one per read descriptor, in the same order
   * - Samples
     - DMA, pyramid filter
     - 128 bits and an end-of-line bit. Each line's bytes start at byte 0 of a new beat, and the last beat of a line carries the remaining bytes in its low bytes
   * - Tile write
     - pyramid filter, tile buffers
     - Write only, never stalled: search or reference, half, word address and 256-bit word
   * - Kernel descriptor
     - sequencer, correlation array
     - ``ILL_KD_*``
   * - Tile read
     - correlation array, tile buffers
     - Half, search word address and reference word address. The words come back ``ILL_TILEBUF_RD_LAT`` advancing cycles later, and the read pipeline holds while ``rd_advance`` is low
   * - Group
     - correlation array, peak unit
     - ``ILL_GH_*`` and ``ILL_KS_*`` headers, 16 C and 16 E values and Ek
   * - Peak
     - peak unit, sub-sample interpolator
     - ``ILL_PK_*``
   * - Kernel result
     - sub-sample interpolator, sequencer
     - ``ILL_KR_*``, in kernel order. The sequencer forwards finest-level results to the strain estimator and writes coarser ones to the field RAM
   * - Record
     - strain estimator, DMA
     - 64-bit records in kernel order
   * - Write descriptor
     - sequencer, DMA
     - ``ILL_WRD_*``, one per job, before its first record

Tiles and fills
~~~~~~~~~~~~~~~

A tile is a run of at most 32 consecutive kernels of one grid column. Its reference rectangle is the union of their clipped footprints and its search rectangle the union of their search footprints, the footprint moved by every legal lag. A kernel with an empty rectangle contributes its own footprint at zero displacement to the search rectangle instead. Each rectangle starts at the word boundary ``ts = 16 floor(z_min / 16)`` below its own first sample and has one pitch P, in words, for all its lines. Line slot s holds frame line ``x_first + s`` at words ``s P`` to ``s P + P - 1``, where ``x_first`` is the rectangle's first line. A tile is accepted when its search rectangle fits in 1,024 words and its reference rectangle in 512 words.

A fill of P words per line needs ``T = 16 P D + 9 (D - 1)`` input samples per line, starting at full-rate position ``D ts - R_D``. The fill descriptor gives how many of them lie before the frame (zeros before), inside it (memory samples) and after it (zeros after). In the rf build the read descriptor fetches the memory samples. The pyramid filter writes exactly P words per line and signals ``fill_done`` with the half after the last word. For D = 1 the pyramid filter passes the samples through.

In the bmode build the memory samples run from frame position ``lo`` to ``hi - 1``, and the mean of each needs M/2 more samples on either side. The read descriptor therefore fetches positions ``f0 = max(lo - M/2, 0)`` to ``f1 - 1`` with ``f1 = min(hi + M/2, N)``, and the fill descriptor adds three fields: ``ILL_FILL_MEAN_LOG`` holds m, ``ILL_FILL_MEAN_FETCH`` the fetched count ``f1 - f0``, and ``ILL_FILL_MEAN_HEAD`` the count ``max(M/2 - lo, 0)`` of copies of ``e[0]`` that stand in for the samples before the frame. The pyramid filter forms every mean from the start of this wider line, repeats ``e[N - 1]`` past the frame's end, and passes only the converted memory samples on, so the widening changes neither the tile rectangles nor the planner's checks. The rf build leaves the three fields zero.

The sequencer issues a tile's read and fill descriptors (reference, then search) only when the half they fill is free, and a tile's kernel descriptors only after both fills are done. The correlation array reports ``tile_release`` with the half once the words of the last read of a descriptor marked ``ILL_KD_TILE_LAST`` have come back from the buffer, which frees the half. Releasing on the request alone would be unsafe, because a read held in the macro outputs by a stall could be disturbed by the next fill's writes. The read channel therefore never waits for a free half.

Kernel descriptor
~~~~~~~~~~~~~~~~~

``ILL_KD_REF_WORD`` and ``ILL_KD_REF_OFFSET`` locate the sample (za0c, xl0c) in the reference half, and line j of the kernel starts ``j * ILL_KD_REF_PITCH`` words further on. ``ILL_KD_SEARCH_WORD`` and ``ILL_KD_SEARCH_OFFSET`` locate the search sample at ``(za0c + ca + a_lo, xl0c + cl + l_lo)``. ``ILL_KD_KA`` and ``ILL_KD_KL`` hold Ka' and Kl'. For an empty kernel the lag fields are 0, ``ILL_KD_EMPTY`` is set, and the search location is the footprint at zero displacement (``a = -ca``, ``l = -cl``). Its one group carries lag (0, 0) with the first, last and row-last flags set and every mask bit clear.

Groups
~~~~~~

For lateral lags l from l_lo to l_hi, and axial blocks b from 0 while ``a_lo + 16 b <= a_hi``, one group covers lags ``a0 = a_lo + 16 b`` to ``a0 + 15`` at lateral lag l. Its beats run over lines j < Kl' and chunks c < ceil(Ka' / 16). In beat (j, c) the kernel vector holds ``A[xl0c + j][za0c + 16 c + i]`` for i < 16, zero where ``16 c + i >= Ka'``, and the window holds 31 search samples from ``B[xl0c + cl + l + j][za0c + ca + a0 + 16 c]``. Lane n adds ``sum_i K[i] W[i + n]`` to its C and ``sum_{i valid} W[i + n]^2`` to its E. Ek is summed during the kernel's first group. A lane whose lag is above a_hi is masked (``ILL_GH_MASK`` bit clear) and its values are undefined. Every group carries the kernel's Ek, final from the end of the first group. A build with fewer lanes (``LANES`` of 8 or 4) forms groups of that many lags, with a0 stepping by ``LANES``. An empty kernel runs one group at its zero-displacement location with every lane masked.

Abort
~~~~~

On the first error the DMA reports it with ``ILL_ERR_*`` and stops issuing. A read error and a write error taken in the same cycle are reported as the read error. From then on it accepts and drops every read beat and every record, and it sends the owed write beats as the interface document describes. The sequencer stops issuing descriptors and waits for the DMA to report ``dma_quiet`` (nothing presented, outstanding or owed). It then asserts ``job_flush`` for one cycle, which returns every unit, the DMA included, to idle with its queues and buffers empty, and reports the abort to the registers.
