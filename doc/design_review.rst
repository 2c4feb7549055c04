Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and worked only from the requirements and the plan. A second review of the plan added three cases (rows 11 to 13). The peak comparison path and the bmode input path were later changed, and the same kind of review of that change added rows 14 to 20. Each row below gives the failing case found, its severity, the fix now in the design and the test or run that covers it. Tests named here are top-level tests in ``dv/tb/tests.list`` unless another testbench is named.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Frame B is zero in the near field, so some legal lags have E = 0 and C = 0. Plain cross-multiplication ties every comparison against such a lag, the relation is not transitive and the reduction order changes the peak.
     - high
     - A zero-energy lag compares by sign alone: two tie, and against a lag with E > 0 it wins exactly when that lag's C is negative.
     - ``zero_energy``, and the peak unit testbench (``dv/unit/peak``) with zero-energy lags mixed into every kernel
   * - 2
     - With Sl = 0 the lateral range is one lag, and the lateral fit read rows that were never computed, left from earlier kernels or jobs.
     - high
     - An axis with a single legal lag is an edge with offset 0. Ring rows carry kernel tags, and neighbours outside the legal rectangle are never read.
     - ``single_lag`` (Sa = 0, Sl = 0 and clipped kernels after a job with full ranges), and the peak unit testbench
   * - 3
     - A write error arrives while a record burst still owes W beats. Completing them writes records after the error.
     - high
     - No new AR or AW after an error. Owed beats that were not yet presented go out with ``wstrb`` zero.
     - ``read_error``, ``write_error``, with memory compared before and after the error
   * - 4
     - One-beat groups (Ka = 8, Kl = 1, Sa = 64, Sl = 8) with the peak unit stalled leave several groups in flight, and one overwrites another.
     - high
     - One pipeline with a single stall computed a cycle ahead from a two-group output buffer.
     - ``stall_small_groups`` with the write channel stalled, the group-count assertions of the array's checker, and the array's unit testbench (``dv/unit/corr``)
   * - 5
     - The block is reset with reads outstanding and a write burst half sent while the memory is not, so the next job receives stale data.
     - high
     - The reset is the AXI ARESETn and is asserted with the interconnect and memory. The testbench resets its memory model and register driver with it.
     - ``reset_traffic``, with an access in the first cycle after reset and a following job checked against the model
   * - 6
     - A three-row buffer slot is rewritten by the next kernel's first row before the running best is final, so the lateral fit reads the wrong neighbour.
     - high
     - A four-row ring tagged by kernel and lateral lag. A slot is rewritten only when no pending decision needs it, and the array stalls otherwise.
     - ``peak_rows``, and the peak unit testbench with peaks in the first, a middle and the last row and short rows that force the stall
   * - 7
     - A grid spanning the whole frame with motion (+40, +3) puts the true match of some kernels outside the frame, so the tracking target cannot be met.
     - medium
     - The tracking target is measured on a grid set inside the frame by the largest motion plus half a kernel.
     - ``tracking_rtl`` (six motion cases on the engine) and the model's tracking measurement in ``make test``, each printing its geometry and every miss
   * - 8
     - A fine-level column split greedily into tiles leaves a long fill behind a short compute.
     - medium
     - Tiles hold at most 32 kernels, and the search union counts the spread of lateral centres.
     - ``reference_job``, which prints cycles per level and array busy from the engine's counters
   * - 9
     - An energy lane (31 squares, prefix sum and difference) planned into two adder stages misses the clock.
     - medium
     - Three adder stages for the energy lanes, with C delayed one stage to stay aligned.
     - The array's unit testbench checks C and E of every lag, and ``make synth`` times the energy lanes at 360 MHz at the slow corner
   * - 10
     - A descriptor FIFO of two 64-kernel tiles needs 13.8 Kbit, not the planned 8 Kbit, and the field RAM width was given two ways.
     - low
     - Tiles of 32 kernels give a 64-entry FIFO of 123-bit descriptors. Field entries are 34 bits in 39-bit macro words.
     - ``large_fifo`` (largest kernel and search on the largest frame), and the macro list of ``make synth``
   * - 11
     - A kernel whose legal rectangle is empty produces no group, so its result and zero-energy flag have no source and the job can hang.
     - high
     - An empty kernel runs one group at zero displacement with every lag masked. It yields Ek and exactly one result, with the edge flag and the centre.
     - ``outside_window`` (multi-level), the array's unit testbench and the peak unit testbench with empty kernels
   * - 12
     - On an abort, clearing the strobes of a W beat that is already presented changes a payload that AXI requires to stay stable, and an offered AR or AW cannot be withdrawn.
     - high
     - A presented request or beat stays unchanged until accepted and counts as issued before the error. Only owed beats not yet presented get ``wstrb`` zero.
     - ``write_error_presented``, and the AXI assertions of the DMA checker and the testbench memory
   * - 13
     - The planner issues fetches with no free tile half, so read data waits on compute and, through a shared memory queue, on the write channel, which can deadlock.
     - high
     - A tile's read and fill descriptors are issued only when its half is free, and the half is released only after its last read has returned.
     - ``shared_queue`` (memory model that serves reads and writes through one in-order queue)
   * - 14
     - On near-tie data (rf with a large constant level, or a nearly flat envelope) the exact comparison took about 20 cycles per pair, one pair at a time, and froze the search, up to about 180 cycles per group instead of about 5. The unpipelined 32-bit mantissa multiplies of the rounded comparison also missed 360 MHz.
     - high
     - The rounded comparison forms its products from 16 by 8-bit partial products in one stage, registers them as carry-save rows and subtracts them in the next. The exact path is a pipeline that takes a pair every cycle and answers in 7 cycles, shared by the reduction tree and the running best.
     - ``near_ties``, the peak unit testbench (``dv/unit/peak``) with every comparison a near tie, and ``make synth``
   * - 15
     - At the reference coarse level a group arrives every 5 cycles. A group's winner nearly ties the running best when the next group arrives, and a near tie inside the tree blocks the next tree level the same way.
     - high
     - The tree stays in kernel and group order. A near tie in the tree holds its group, and one at the running best holds the next group, for the exact path's latency: 8 cycles, and one more for each further near tie settled in the same hold. The specification states the resulting worst-case rate.
     - ``near_ties``, and the peak unit testbench with near-tie pairs in one group, across a group boundary and at the running best
   * - 16
     - A kernel with Ek = 0, or lags with C = 0, against a textured window puts a zero on both sides of every comparison, inside the rounding bound, so every comparison would take the exact path and run about 16 times slower.
     - medium
     - Each candidate carries an inexact bit. A comparison with a zero operand, or whose operands fit the mantissa, is settled by the rounded path and never takes the exact path.
     - ``near_ties`` (zero-energy and zero-correlation jobs, with their cycles per lag), and the peak unit testbench, which fails such a kernel if it uses the exact path
   * - 17
     - With Sl = 0 and a lateral centre that moves an edge kernel's footprint off the frame, the legal rectangle is empty, so no group would reach the peak unit and no record would be formed.
     - medium
     - Already handled as in row 11: an empty kernel runs one group at zero displacement with every lag masked, which yields its Ek and exactly one result.
     - ``outside_window``, and the array's and the peak unit's testbenches with empty kernels
   * - 18
     - With Sa = 0 and an 8 by 1 kernel, groups of one lag arrive every cycle at a running-best comparison that takes 4 cycles.
     - low
     - The peak unit admits at most one group per running-best loop time, whatever its lag count, and stalls the array otherwise.
     - ``stall_small_groups`` with the group-count assertion of the array's checker, and the group-spacing assertion of the peak unit's checker (4- and 8-lane builds of the peak unit testbench)
   * - 19
     - In the bmode build with D = 1, a kernel of 256 x 15, a search of +/-64 x +/-8 and M = 256, counting the mean window's widening in the tile window needs 41 words by 31 lines, 1,271 words against 1,024 per half, so a legal job cannot be planned.
     - medium
     - The widening is fetch-only. The read takes M/2 more samples on each side where the frame has them, the pyramid filter forms every mean from the start of that wider segment and drops the widening before the tile writer, so tile windows and the planner's checks count level samples only.
     - ``mean_window_largest`` (largest kernel and search at D = 1 with M = 256) and ``mean_window_tiles`` (tiles that meet at a segment edge), checked against the model
   * - 20
     - The bmode build correlated raw envelope levels with one global offset removed, which left every lag's NCC near 1, weakened the peak and made most comparisons near ties.
     - high
     - Each envelope line has its local mean over M samples removed before the decimators, with M a power of two from 16 to 256 and the line's end samples repeated past its ends.
     - ``tracking_rtl`` and ``accuracy_rtl`` on the bmode build, and the model check of ``make test``. The bmode tracking target is still missed, as the README's known issues say

Plane-wave beamformer
---------------------

The beamformer's plan was reviewed in the same way before its design work, and its amendments were reviewed again once the specification had fixed every rule. Rows B1 to B5 come from the first review. The model's accuracy measurement then found B6, which changed the plan, and the review of the amended plan added B7 to B10. Tests named here are in ``dv/pwb/tb/tests.list`` (run as ``pwb_<name>``) unless another testbench is named.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - Reference job at +8 degrees with t0 = 0 and Ns = 2,048: the last band's channel range reaches about sample 2,222, so a fill of 512 samples from klo reads the start of the next channel's line, or past the end of the data of channel 127 of the last angle. With t0 > 0 the first band starts below sample 0, and with Ns = 64 most of a fill belongs to other channels.
     - high
     - A fill reads only the recorded samples klo_c = max(klo, 0) to min(klo_c + 511, Ns - 1), and the half starts at klo_c (see B8). Samples outside 0 to Ns - 1 read as zero in the taps, and an empty fill reads nothing and still completes.
     - ``fill_past_end``, ``band_edges``, ``samples_64`` and ``samples_8192``, with the testbench memory failing any read beat that holds no recorded sample, and the DMA checker's read-range assertion
   * - B2
     - A transmit term rounded to T/16 is the same for all 128 taps of a pixel, so its error does not average out, and one steered angle at four samples per period misses the 40 dB accuracy target.
     - high
     - The transmit term is carried with 16 fractional bits and rounded to T/64, and the position has a 6-bit interpolation fraction.
     - The accuracy measurement of the model check (``dv/pwb/model/pwb_model_check.c``) and ``point_targets``
   * - B3
     - q = 2, Nx = 255, p16 = 16, 0 degrees, F16 = 64: a planner counting pixels takes Z = 257, but with four rows a word the accumulator then needs 16,575 words against 16,384, and the last columns overwrite the first.
     - high
     - The planner counts whole words per lane bank, P ceil(Z / 4) <= 8,192.
     - ``q2_wide`` and ``accumulator_words``, with the compounder checker's assertion that no word is written twice by one angle of a band
   * - B4
     - Both lanes produce a pixel a cycle in lockstep, so writing column c's whole segment before column c + q's fills the lane-1 buffer and stalls the array before column c's segment ends.
     - high
     - The two lanes' bursts of a pass alternate, lane 0 first, and the DMA buffers 64 beats per lane.
     - ``reference_write_stall``, ``write_stall`` and ``odd_columns``
   * - B5
     - Unbounded ``ROW_A`` lets a position rise by more than a sample a row or fall, and a large ``COL_A`` pushes the two lanes of a channel out of its sample window.
     - high
     - Entry rules 10 and 11 bound ``ROW_A`` to 0 to 32 and ``COL_A`` to 64 p / q, in T/64.
     - ``steering_bounds`` and ``entry_rules``, at and just beyond each bound
   * - B6
     - A receive term rounded to T/16 differs between channels but still leaves an error near -36 dB for one angle at four samples per period, below the 40 dB target.
     - high
     - The generators keep their T/16 root and residual, and four compares give the receive path rounded to T/64.
     - The accuracy measurement of the model check, and the delay generator's unit testbench, which checks every rx64 against round(4 sqrt(N))
   * - B7
     - A lone lane-0 column over the last element at +10 degrees: lane 1's column lies past the array span, which the planner does not count, and its in-aperture taps read one to six samples past klo + 511.
     - low
     - Lane 1 of a lone pass takes weight 0 on every tap and needs no sample.
     - ``one_column`` and ``odd_columns``, and the tap array's unit testbench (passes without lane 1)
   * - B8
     - Ns = 512, p16 = 64, one angle at 45 degrees, a_min = 64, F16 = 8: at row 0 the planner's bound spans 616 samples, so the job is refused with ROW_FIT although every recorded sample that it reads lies in one half.
     - low
     - The fit test counts only the recorded samples. With klo_c = max(klo, 0), it holds when min(khi, Ns - 1) - klo_c <= 511, and the band's half, fill and pass descriptors start at klo_c. A job with Ns <= 512 always fits the channel buffer.
     - ``row_fit_clipped`` runs this job. ``entry_rules`` checks ROW_FIT on a job that no half can hold.
   * - B9
     - Job A aborts, software resumes without popping A's record, and job B aborts. ``ERR_ADDR`` then shows B's address beside A's record.
     - low
     - The interface states that ``ERR_ADDR`` belongs to the latest abort and is not part of a record.
     - ``halt_flush`` and ``read_error``
   * - B10
     - rx64 reaches 264,152 at row 8,191, above the largest 19-bit signed value, so a signed reading of the row bus turns it negative.
     - low
     - The row bus slots are unsigned, and the tap array zero-extends them.
     - The delay generator's unit testbench (rows 0 to 8,191 at every pitch)

The second review also checked that every position still rises by 0 or 1 sample a row with rx64, that the planner's bound holds for every in-aperture tap of a valid lane over random legal jobs at the field limits, that the completion FIFO cannot stall the queue, and that every output burst keeps within 16 beats and 4 KB.
