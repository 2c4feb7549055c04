Beamformer specification
========================

This document defines every value that the plane-wave beamformer computes, bit for bit, and the order in which it works. The C model's fixed-point path follows it exactly, and where the RTL and the model disagree, this document decides which one is fixed. Ports, registers, the descriptor and the entry rules are in the beamformer interface document (doc/pwb_interface.rst). Widths, fields and codes are in ``rtl/ill_pwb_defs.vh``.

Division written here as ``floor(a / b)`` is exact integer division rounded toward minus infinity, and ``>>>`` is an arithmetic shift right, which is the same thing for a power of two. No divider is built for a per-row or per-tap quotient.

Geometry
--------

Distances are in sample lengths (c T), so a path of one sample length takes one sample period. The 128 elements sit at x_i = i p for i = 0 to 127. The pitch is given as ``p16``, in 1/16 sample lengths (16 to 64). Image columns lie on a grid of p/q with q = 1 or 2, and column c (0 to Nx - 1) sits at

    x16(c) = x_first16 + c p16 / q

in 1/16 sample lengths. When q = 2, ``p16`` must be even, so every column is a whole number of 1/16 sample lengths. Image row n lies at depth z = n / 2 sample lengths, so z16 = 8 n.

Transmit term
~~~~~~~~~~~~~

Each angle a has three descriptor fields: ``origin`` (signed, T/64 with 8 fractional bits), ``row_a`` (signed field, legal values 0 to 32 T/64 per row, 16 fractional bits) and ``col_a`` (signed, T/64 per column, 16 fractional bits). The transmit term of angle a at row n and column c is the exact integer

    tx(a, n, c) = origin_a * 2^8 + n row_a + c col_a

in T/64 with 16 fractional bits (42-bit signed arithmetic never overflows for legal fields), rounded half up to T/64:

    txr(a, n, c) = (tx(a, n, c) + 2^15) >>> 16

Software computes the fields from the steering angle theta: row_a = 32 cos(theta), col_a = 64 (p / q) sin(theta), and origin_a = 64 (x_first sin(theta) - min(0, 127 p sin(theta))), each rounded to its field's resolution. The hardware takes the fields as given.

Receive term
~~~~~~~~~~~~

For a lateral offset d16 (1/16 sample lengths, signed) the receive path in T/16, rounded half up, is

    rx(n, d16) = round(sqrt(64 n^2 + d16^2))

It is the unique integer r with r = 0 when the radicand N = 64 n^2 + d16^2 is zero, and otherwise r^2 - r < N <= r^2 + r. A tie cannot occur, because N is an integer. The generators track r and the residual e = N - r^2 row by row. The position uses the receive path rounded to T/64,

    rx64(n, d16) = round(4 sqrt(N)) = 4 r + h

where h = 0 when r = 0, and otherwise h is -2 plus the number of these four conditions that hold:

    64 e >= -48 r + 9,   64 e >= -16 r + 1,   64 e >= 16 r + 1,   64 e >= 48 r + 9

Each condition is (4 r + j + 1/2)^2 <= 16 N for j = -2 to 1, and e in (-r, r] leaves h in -2 to 2, so four compares per generator give the finer rounding with no square root of its own. A receive term in T/16 would leave an error near -36 dB for one angle at four samples per period, because its rounding does not average out over the aperture well enough.

Sample position
~~~~~~~~~~~~~~~

The 256 taps of a row are two lanes of 128 channels. Lane 0 beamforms column c and lane 1 beamforms column c + q, which lies one pitch to the right. The 129 receive generators are indexed by j = -1 to 127 and hold the offset

    d16(j) = x16(c) - j p16

so lane 0 channel i uses generator j = i and lane 1 channel i uses generator j = i - 1. In the position of a tap, lane L (column c_L) at row n and channel i is

    s = txr(a, n, c_L) + rx64(n, d16) - t0

in T/64, where t0 is the descriptor's acquisition start (unsigned, T/64). The sample index and interpolation fraction are

    k = s >>> 6,    f = s & 63

Receive apodization
-------------------

The half-aperture at row n, in 1/16 sample lengths, is

    a16(n) = max(amin16, floor(n G / 1024)),   amin16 = a_min p16,   G = floor(65536 / F16)

where ``F16`` is the F-number in 1/16 (8 to 64) and ``a_min`` is in pitches (1 to 64). G is formed once per job. The table index and weight of a tap with offset d16 are

    idx = 32 when |d16| >= a16(n), otherwise floor(32 |d16| / a16(n))

    w = 0 when idx = 32, otherwise apod[idx]

where ``apod`` is the descriptor's table of 32 unsigned 8-bit weights. A tap with w = 0 is outside the aperture. Because a16(n) never falls as n rises, a tap that enters the aperture stays in it for the rest of the pass.

Tap, lane and pixel arithmetic
------------------------------

Channel i of the angle holds samples x_i[0] to x_i[Ns - 1] (16-bit signed). A sample outside that range reads as zero:

    v(k) = x_i[k] when 0 <= k <= Ns - 1, otherwise 0

Each tap interpolates and weights:

    u = v(k) + (((v(k + 1) - v(k)) f + 32) >>> 6)
    product = w u

u always lies between v(k) and v(k + 1), so it fits 16 bits signed, and the product fits 24 bits signed. A tap with w = 0 contributes 0 whatever it reads.

Each lane sums its 128 products exactly:

    S = sum over i of product_i        (31-bit signed)

Because every weight is at most 255 and every u lies in -32768 to 32767, S lies in -128 x 255 x 32768 to 128 x 255 x 32767, so |S| < 2^30 - 2^10.

Let A be the number of angles and g = ceil(log2(A)) (0 for one angle, 4 for 9 to 16). The value that angle a adds to the pixel is

    v_a = (S + 2^(6 + g)) >>> (7 + g)

so |v_a| < 2^(23 - g), and the sum over all angles

    acc = sum over a of v_a

always fits the 24-bit accumulator without saturation. The output sample, with the descriptor's output shift sh (0 to 15), is

    out = sat16((acc + r) >>> sh),   r = 2^(sh - 1) when sh > 0, otherwise 0

where sat16 clamps to -32768 and 32767. Every output pixel that the clamp changes is counted in the completion record's saturation count.

Passes and bands
----------------

Column c belongs to lane 0 when floor(c / q) is even. Its partner is column c + q, which runs in lane 1 of the same pass when c + q <= Nx - 1. A lane-0 column without a partner runs alone. Lane 1 then produces nothing, and its 128 taps take weight 0 and need no sample, because column c + q lies outside the image and the planner does not count it. The passes of a band are the lane-0 columns in increasing order, numbered pi = 0 to P - 1. With q = 1 the pairs are (0, 1), (2, 3) and so on. With q = 2 they are (0, 2), (1, 3), (4, 6), (5, 7) and so on.

The image is cut into bands of consecutive rows. Band 0 starts at n_first, and band b + 1 starts at the row after band b ends. For each band, every angle runs in descriptor order, and for each angle every pass in order. A pass runs the band's rows in increasing order, one row a cycle when nothing stalls.

Band planner
~~~~~~~~~~~~

The rows Z of the band that starts at row n0 are the largest Z with 1 <= Z <= n_last - n0 + 1 (n_last = n_first + Nz - 1) that meets both limits:

- Accumulator: P ceil(Z / 4) <= 8192. Each lane has its own bank of 8192 words of 4 rows, and lane 0 holds P columns.
- Channel buffer: fit(a, n0, n0 + Z - 1) holds for every angle a.

With n1 = n0 + Z - 1, the fit test of angle a is

    slo = min(txr(a, n0, 0), txr(a, n0, Nx - 1)) + 32 n0 - t0
    klo = 16 floor(slo / 1024)
    klo_c = max(klo, 0)
    dspan16 = max(x16(Nx - 1), 127 p16 - x16(0))
    dmax16 = min(a16(n1) - 1, dspan16)
    shi = max(txr(a, n1, 0), txr(a, n1, Nx - 1)) + rx64(n1, dmax16) - t0
    khi = (shi >>> 6) + 1
    fit holds when min(khi, Ns - 1) - klo_c <= 511

klo_c is the first sample of the band's half, and min(khi, Ns - 1) is the last recorded sample that the band can read. The test counts only the recorded samples, because a tap reads zero for every other sample. When khi < 0 or klo >= Ns, the band reads no recorded sample, the difference is negative and the fit holds. When Ns <= 512, the fit holds for every band, so only the accumulator limits Z.

Every tap reads k >= klo, because rx64(n, d16) >= 32 n and txr rises with n and is monotonic in c. Every tap that is inside its aperture at some row of the band reads k + 1 <= khi at every row of the band, because its position never falls. A recorded sample that such a tap reads therefore lies in klo_c to min(khi, Ns - 1), which the fit test keeps within klo_c to klo_c + 511. So the half holds every recorded sample that an in-aperture tap reads. Such a tap may also read samples below 0 or above Ns - 1 that lie outside the half. Their words hold other samples or old data, and the tap uses zero for them. klo_c depends only on n0 and khi never falls as n1 rises, so the fit test is monotonic in Z, the largest Z is well defined and any search that finds it is correct.

When Z = 1 fails for some band, a single row cannot fit the channel buffer, and the job is illegal with code ROW_FIT. The entry check runs the planner over every band of the job before any channel data is read, so such a job reads and writes nothing.

Fills
~~~~~

Band b of angle a is read into one half of the channel buffer. The half holds samples klo_c to klo_c + 511 of every channel, with klo_c from the band planner. Sample k lives in word (k >>> 4) & 31 of its channel, at position k & 15 within the word. The fill reads, for every channel i, only the recorded samples

    k_start = klo_c,   k_end = min(klo_c + 511, Ns - 1)

at bytes ch_base + a ch_angle_stride + i ch_line_stride + 2 k (k_start to k_end). When klo < 0 the half starts at sample 0, not at klo. When k_start > k_end the fill is empty. It reads nothing and still completes. The part of a word past k_end is written with zeros, and words that the fill does not write keep old data. A tap that reads a sample outside 0 to Ns - 1 uses zero whatever the buffer holds.

Output
~~~~~~

Pixel (c, n) is written as a 16-bit little-endian sample at

    out_base + c out_stride + 2 (n - n_first)

The last angle of a band produces the band's output, pass by pass. The pixels of one pass and one column form a line segment of Z samples. Each segment is cut into bursts at every 256-byte address boundary. The bursts of a pass go out alternately, lane 0 first (a burst of column c, then a burst of column c + q), and when one column has no burst left, the other column's bursts follow. Bands and passes are written in order. Beats carry strobes for the bytes of the segment only, so no byte outside the output lines is written and every pixel is written exactly once.

Units
-----

The block is one clock domain with one synchronous active-low reset (``aresetn``). Every unit follows the house handshake: a transfer happens in a cycle with valid and ready both high, and valid, once high, holds its data until the transfer.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Contents
   * - Registers and job queue
     - ``ill_pwb_regs``
     - AXI4-Lite slave, 8-entry queue of descriptor addresses, completion FIFO, counters, interrupt
   * - Descriptor and sequencer
     - ``ill_pwb_seq``
     - descriptor fetch, entry check, band planner (own ``ill_pwb_isqrt``), fill, pass and segment order, half ownership, abort and flush
   * - DMA
     - ``ill_pwb_dma``
     - AXI4 master, descriptor reads, band fills into the channel buffer, output segment writes, error abort
   * - Channel buffer
     - ``ill_pwb_chbuf``
     - two halves of 16 banks of 256 words by 256 bits, behind ``ill_ram_sp``
   * - Delay generator
     - ``ill_pwb_delay``, ``ill_pwb_isqrt``
     - pass loader, 129 receive generators with apodization weights, two transmit accumulators
   * - Tap array
     - ``ill_pwb_taps``
     - channel sample windows, 256 interpolators and weight multipliers, two adder trees
   * - Compounder
     - ``ill_pwb_compound``
     - band accumulator, angle rounding, output shift and saturation, pixel streams

Unit interfaces
~~~~~~~~~~~~~~~

The sequencer holds the job configuration (``cfg``, fields ``ILL_PWB_CFG_*``, and ``cfg_apod``, weight j in bits 8 j + 7 to 8 j) stable from the cycle the datapath's first pass descriptor is issued until the job completes. ``job_flush`` is a one-cycle pulse from the sequencer that empties every datapath queue, pipeline and counter of the job in the next cycle. It is sent after an abort, once the DMA is quiet.

.. list-table::
   :header-rows: 1

   * - From, to
     - Signals
     - Meaning
   * - regs to seq
     - ``job_valid``, ``job_ready``, ``job_addr``
     - Oldest queued job's descriptor address. Valid when a job is queued, the queue is not halted, no job runs and the completion FIFO has a free entry. The transfer starts the job.
   * - seq to regs
     - ``job_done``, ``done_tag``, ``done_status``, ``done_saturated``, ``done_err_addr``
     - One-cycle pulse when the running job completes, with its record. ``done_status`` is ``{write, resp[1:0], code[3:0]}``.
   * - seq to regs
     - ``checking``, ``plan_valid``, ``plan_rows``, ``plan_bands``
     - Descriptor fetch or entry check in progress. Pulse with the first band's rows and the band count of an accepted job.
   * - seq, taps, dma, compound to regs
     - ``count_fill``, ``count_start``, ``count_busy``, ``count_stall``
     - One-cycle strobes for the cycle counters of the interface document.
   * - seq to dma
     - ``desc_valid``, ``desc_ready``, ``desc_addr``
     - Read the 384-byte descriptor at a 16-byte aligned address.
   * - dma to seq
     - ``desc_beat_valid``, ``desc_beat_data``, ``desc_beat_last``
     - The descriptor's 24 beats in address order, one a cycle at most. The sequencer always takes them.
   * - seq to dma
     - ``fill_valid``, ``fill_ready``, ``fill_data`` (``ILL_PWB_FD_*``)
     - One band fill: address of sample k_start of channel 0, line stride, k_start, sample count k_end - k_start + 1, half, empty flag.
   * - dma to seq
     - ``fill_done``
     - Pulse when every word of the oldest fill is written into the channel buffer (at once for an empty fill). Fills complete in order.
   * - dma to chbuf
     - ``chw_valid``, ``chw_half``, ``chw_channel``, ``chw_word``, ``chw_data``
     - One 256-bit word of 16 samples, sample k & 15 in bits 16 (k & 15) + 15 to 16 (k & 15). Always accepted.
   * - seq to delay, seq to compound
     - ``pass_valid``, ``pass_ready``, ``pass_data`` (``ILL_PWB_PD_*``); ``cpass_valid``, ``cpass_ready``, ``cpass_data``
     - One pass, in order, to each unit: tx(a, n0, c) and tx(a, n0, c + q) with 16 fractional bits, row_a, first row n0, rows Z, x16(c), lane 1 valid, half, klo_c, pass index, first angle, last angle, last pass of its half's band and angle, last pass of the job.
   * - seq to taps
     - ``half_filled[1:0]``
     - Level per half: its fill is complete and the taps may read it.
   * - taps to seq
     - ``half_release[1:0]``
     - Pulse when the last read of the last pass of a half's band and angle has been issued. The sequencer then clears ``half_filled`` and may refill that half.
   * - delay to taps
     - ``row_valid``, ``row_ready``, ``row_base0``, ``row_base1``, ``row_rx``, ``row_weight``, ``row_first``, ``row_last``, ``row_half``, ``row_half_last``, ``row_lane1``
     - One row: txr - t0 of each lane (signed T/64), rx64 of the 129 generators (generator j + 1 in slot j + 1) and their weights, first and last row of the pass, the pass's half, its half-last flag and lane 1 valid.
   * - taps to chbuf
     - ``rd_half``, ``rd_en[15:0]``, ``rd_addr``, ``rd_data``
     - Bank b holds channels b, b + 16 and so on. Channel ch, word w is at bank ch & 15, address 32 (ch >>> 4) + w. Read data is valid in the cycle after ``rd_en``.
   * - taps to compound
     - ``sum_valid``, ``sum_ready``, ``sum0``, ``sum1``, ``sum_last``
     - Lane sums S of one row (31-bit signed each), and the pass's last row.
   * - seq to dma
     - ``seg_valid``, ``seg_ready``, ``seg_data`` (``ILL_PWB_SD_*``)
     - One output pass: segment address of column c and of column c + q, lane 1 valid, rows Z, last segment of the job.
   * - compound to dma
     - ``pix_valid[1:0]``, ``pix_ready[1:0]``, ``pix_data`` (lane L in bits 16 L + 15 to 16 L)
     - Output samples of each lane in row order. The lanes are independent handshakes.
   * - dma to seq
     - ``out_done``
     - Pulse when every write response of the job's last segment has been received.
   * - dma to seq
     - ``dma_error``, ``dma_error_data`` (``ILL_PWB_ERR_*``), ``dma_quiet``
     - Pulse at the first non-OKAY response with its burst address, response and direction. Quiet when nothing is outstanding or owed.
   * - compound to seq
     - ``saturated``
     - Saturation count of the running job, cleared by ``job_flush`` and at job start.

Port names follow the table. A unit that sends a handshake names its ports ``m_<name>_valid``, ``m_<name>_ready`` and ``m_<name>_<field>``, and the unit that receives it uses ``s_`` (for example ``m_fill_valid`` in the sequencer and ``s_fill_valid`` in the DMA, ``m_desc_beat_data`` in the DMA and ``s_desc_beat_data`` in the sequencer). Pulses and levels keep the names of the table (``job_done``, ``half_filled``, ``fill_done``). Wide row buses are packed with slot 0 in the low bits: ``row_rx`` has 129 unsigned slots of 19 bits (``ILL_PWB_RX64_W``, rx64 is at most 264,152), ``row_weight`` 129 slots of 8 bits, ``rd_addr`` 16 slots of 8 bits and ``rd_data`` 16 slots of 256 bits. Every unit has ``aclk`` and ``aresetn``, and the datapath units take ``cfg``, ``cfg_apod`` and ``job_flush``.

``ill_pwb_isqrt`` is a pipeline that takes one radicand a cycle (``s_valid``, ``s_radicand`` of 34 bits, ``s_tag``) and returns, a fixed number of cycles later, ``m_valid``, ``m_root`` = rx and ``m_residual`` = radicand - root^2 (signed) with the same tag. It has no ready, so its users must take every result.

Receive generators
~~~~~~~~~~~~~~~~~~

A generator holds r = rx(n, d16) and the residual e = 64 n^2 + d16^2 - r^2. Moving from row n to n + 1 adds 64 (2 n + 1) to the radicand. The new root is r + s for the smallest s in 0 to 8 with

    e + 64 (2 n + 1) - s (2 r + s) <= r + s

and the new residual is e + 64 (2 n + 1) - s (2 r + s). The generator's output rx64 = 4 r + h is formed from the new r and e. Every step from 0 to 8 is tested in every row, because near n = 0 the step changes by several units from one row to the next. The loader sets each generator to its exact state at the pass's first row through ``ill_pwb_isqrt`` while the previous pass runs.

Invariants
~~~~~~~~~~

The checkers assert these in simulation:

- Every output pixel is written exactly once, and no byte outside the output lines is written.
- No read leaves a channel's recorded samples: every read burst lies within the 16-byte beats that hold bytes of samples k_start to k_end of one channel.
- No tap of a valid lane inside its aperture needs a word that holds a recorded sample but lies outside its half's klo_c to klo_c + 511.
- Every receive value equals rx64(n, d16).
- No accumulator word is written twice by one angle of a band.
- Updates of one accumulator entry happen in angle order.
