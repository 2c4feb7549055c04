Verification
============

The engine is verified against one transaction-level C model (``dv/model``), written from this specification. A job goes in as its register image and the frames in memory, and the model returns the records, the per-kernel displacement, NCC and flags, and a double-precision path with the same geometry for the accuracy targets. The fixed-point path must match the RTL bit for bit. A seeded speckle generator makes the test frames from point scatterers, a Gaussian-windowed pulse and known affine motion, and an envelope path with log compression makes bmode frames. ``scripts/ncc_crosscheck.py`` checks the double path against an NCC built on ``scipy.signal.correlate``.

Testbenches
-----------

The top-level testbench (``dv/tb``) drives the register slave, serves the master from an AXI4 memory with random latency, per-channel backpressure, error injection, a long write stall and an optional single in-order queue for reads and writes, and resets the memory with the engine. The scoreboard computes every job's records with the model at submit time and compares every record in memory bit for bit. It also checks that no byte outside the record area changes, that every record is written exactly once and in order, that no byte changes after an error response, that ``|NCC|`` never exceeds 32,768, that sub-sample offsets lie in (-0.5, 0.5], and that the integer peak is the exact maximum over the legal window. A cycle watchdog ends a hung test.

The correlation array and the peak unit also have their own testbenches (``dv/unit/corr``, ``dv/unit/peak``) with reference code written from this specification, and ``dv/unit/common`` checks the FIFO, skid buffer, RAM wrappers and divider. Concurrent assertions in ``dv/checkers`` are bound to every unit and check its handshakes, queues and invariants in every test. The valid and ready rules come from one shared checker, ``ill_handshake_checker.sv``: valid is held until ready, the payload is stable while valid waits, and where the unit requires it, valid or ready is low in reset. Each unit's checker instantiates it once per handshake under the handshake's name (``u_ar_handshake``, for example), so a failure message names the handshake.

Tests
-----

``make test`` runs every line of ``dv/unit/tests.list`` and ``dv/tb/tests.list``, each on its fixed seed, and then the model's target measurement. A line marked ``# known:`` runs and is reported, but its failure is listed as a known issue and does not fail the target.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``smoke``, ``random_jobs``, ``random_multilevel``
     - Single-level and multi-level jobs, directed and random on fixed seeds
   * - ``register_access``, ``register_roles``, ``irq``
     - Every register, reset values, same-cycle read and write, W1C races, interrupt enables
   * - ``entry_rules``, ``queue_full``, ``halt_flush``
     - One illegal job per entry rule, a submit with eight jobs queued, abort with jobs queued, resume and flush
   * - ``axil_handshakes``, ``register_map_sweep``
     - Address and data in either order with gaps, held responses, a read and a write in one cycle, every unlisted offset, every strobe pattern on every job register, and writes to read-only registers
   * - ``irq_clear_race``, ``queue_reports``, ``abort_resume_race``
     - Interrupt clears in the cycle of a new event, staging writes during the entry check, completions of many jobs in order, a halted queue filled and flushed, and a resume in the cycle of an abort
   * - ``kernel_one_line``, ``kernel_limits``, ``search_limits``, ``decimation``
     - Kl = 1, Ka of 8 and 256, searches of 0 and the maximum in each axis, every D
   * - ``geometry_corners``, ``level_orders``, ``grid_shapes``, ``frame_limits``
     - Every corner of kernel and search size at every D with full-scale samples, decimation orders over the levels with centres at their extremes and medians half way, grids of one kernel to 8,192 kernels with the largest steps, tiles at their word limits, frames of one level sample, and addresses at the 40-bit limit. Each job also checks ``BUSY_CYCLES`` against the model's array beats
   * - ``edge_clip``, ``outside_window``, ``single_lag``
     - Kernels clipped at every edge, empty legal rectangles, single-lag axes after full ranges
   * - ``zero_energy``, ``identical_frames``, ``exact_ties``, ``peak_rows``
     - Zero-energy kernels and lags, NCC saturation, ties, peaks in the first, middle and last rows
   * - ``largest_frame``, ``large_fifo``, ``back_to_back``
     - The largest frame with the smallest kernel, the largest kernel and search, jobs of different sizes back to back
   * - ``stall_small_groups``, ``write_stall_long``, ``backpressure``, ``shared_queue``
     - One-beat groups with a stalled write channel, stalls of thousands of cycles, random backpressure, one shared memory queue
   * - ``read_error``, ``write_error``, ``write_error_owed``, ``write_error_presented``, ``error_range``
     - Read and write errors in mid-job, with write traffic in flight, and memory compared with the model at the error and after it
   * - ``read_error_beat``, ``error_response_kinds``, ``error_requests_pending``
     - Errors on a middle, last or line-crossing read beat, EXOKAY, a second error code on every later response, and errors taken while an address waits for its ready
   * - ``errors_same_cycle``
     - A read error and a write error with different codes taken in the same cycle, reported as the read error, with no write after it, the queue halted and the next job run after ``RESUME``
   * - ``dma_alignment_pages``, ``stall_channels_long``
     - Frame bases and line starts at every legal offset in a beat, address carries past bit 32, records ending at and past a 4 KB page, and every channel held for thousands of cycles, with write data ahead of its address
   * - ``reset_traffic``, ``random_start``
     - Reset in mid-traffic with an access in the first cycle after it, and a start from random register contents
   * - ``strain_windows``
     - Every strain window from 3 to 31 on columns of 1 to 40 kernels, masks at the top, middle and bottom of columns, a saturating slope, and the mean strain of a uniform compression
   * - ``fit_offsets``, ``median_centres``, ``strain_masks``
     - Peaks on every edge and corner of the search, offsets of exactly +0.5 and the clamp at -0.5, flat parabolas, neighbours of zero energy or NCC, medians of equal and outlying coarse fields at every decimation ratio, and strain windows with 0 to 3 kernels kept and thresholds at a record's NCC. Each is also checked against a second implementation of the specification's rules in the testbench
   * - ``near_ties``
     - Near ties on nearly every comparison of the peak unit, zero-energy kernels and lags with C = 0, each job with its cycles per lag and exact comparisons
   * - ``mean_window_largest``, ``mean_window_tiles``, ``mean_window_short_lines``, ``mean_window_range``, ``mean_window_decimation``
     - The bmode mean window with the largest kernel and search at M = 256, columns split across tiles, lines shorter than M, every legal M, and D = 8
   * - ``mean_window_entry``, ``version``
     - The mean window's entry rule (any M on the rf build) and the ``VERSION`` register
   * - ``reference_job``, ``accuracy_rtl``, ``tracking_rtl``
     - The three targets measured on the engine
   * - ``tracking_rtl_sized``
     - The bmode tracking of ``tracking_rtl`` with kernels sized to the envelope's speckle

Most tests also run on the bmode build (lines with ``define=ILL_TB_BMODE``).

Error tests
-----------

Each error test arms the testbench memory to answer one burst with SLVERR or DECERR, picked at random, and checks the abort as the interface document specifies it. ``COMPLETION`` must show the abort with the response, direction and address of the failing burst, ``STATUS`` must read halted, and the abort cause must be set. The register slave's checker also asserts on every abort that the abort cause is set and that a done cause that was clear stays clear. ``IRQ_STATUS`` is read after ``COMPLETION`` has shown the abort, because the abort sets both and the cause stays set until it is cleared, whereas a read ahead of ``COMPLETION`` can miss it. A job submitted after ``RESUME`` must then run clean.

Every test must reach its case and fails when it does not. All five run on both builds.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - How the memory reaches it
   * - ``read_error``
     - Read errors on the first and the twelfth read burst, and one while a record burst is part-sent
     - For the last case it holds the write data once a record burst has sent a beat, and fails the next read burst that it starts to return
   * - ``write_error``
     - Write errors on the first and the third record burst
     - The error response comes after the usual delay
   * - ``write_error_owed``
     - A write error while a later record burst is part-sent and owes beats
     - The error response waits until a later burst has sent a beat and presents its next one, which is held until one cycle after the error
   * - ``write_error_presented``
     - A write error while a write beat is presented and held
     - As for ``write_error_owed``, with the beat held for 30 cycles after the error
   * - ``error_range``
     - A read error on any burst that overlaps 64 bytes of frame B
     - Every burst in the range fails

In the three cases with a record burst part-sent, the memory copies the record area when the master takes the error. Every record in the copy must be the model's record or untouched, and at least one must have been written. Afterwards memory may differ from the copy only by beats that were presented by the cycle of the error, and those bytes must hold the model's records. Every beat presented after the error must have ``wstrb`` zero, and at least one such owed beat must have been sent. A memory that waits for a case gives up after 40,000 cycles and answers normally, so the test fails rather than hangs.

Targets
-------

``reference_job`` runs the reference job (rf, 128 lines by 2,048 samples, 64 by 64 kernels, three levels) and prints the engine's cycle and busy counters against the throughput targets. Its memory answers reads after 40 cycles and write responses 20 cycles after the last beat, at one beat per cycle with no backpressure. On the bmode build the same job runs with its coarse and fine levels, and its figures are judged against the rf limits for comparison.

``accuracy_rtl`` compares the engine's records of three motions of the reference job with the model's double path. ``tracking_rtl`` runs one of six motions per line of the list (up to 40 samples and 3 lines, 2% compression, 20 dB SNR) and prints every kernel that lands more than one sample or one line from the truth. Both tests run on both builds, and ``model_check all`` measures the accuracy and tracking figures of both builds on the model alone, on its own seeds.

The frames of ``accuracy_rtl``, ``tracking_rtl``, ``tracking_rtl_sized`` and the model check's accuracy and tracking measurements come from the model's speckle generator with its default pulse, beam, scatterer density and 50 dB log compression, which no test or check changes. Each frame is 128 lines of 2,048 samples. Scatterers lie at uniformly random positions, 0.5 per sample and line, with amplitudes drawn from a unit Gaussian, and frame B holds the same scatterers moved by the case's motion and strain. Each scatterer's echo is a carrier of 0.05 cycles per sample (20 samples a period) under a Gaussian envelope of sigma 10 samples, cut at 4 sigma, and it reaches the neighbouring lines with a Gaussian weight of sigma 1 line, cut at 3.5 lines. White Gaussian noise is added to every sample of both frames, with a standard deviation 20 dB below the RMS of frame A's echo.

- rf: the sum of echoes and noise, scaled so that the largest magnitude in either frame is 0.9 of 32,767, and rounded to 16 bits.
- bmode: the echoes of the complex pulse, the carrier's cosine and sine under the same envelope, so the real part is the rf echo of the same frame's scatterers. Noise of the same standard deviation is added to each part. The envelope, the magnitude, is divided by the largest envelope in either frame and log-compressed over 50 dB into a byte, ``round(255 * clamp(1 + 20 log10(e) / 50, 0, 1))``, so the largest envelope reads 255 and anything 50 dB below it reads 0.

The accuracy, tracking and mean strain figures hold for these data. No other carrier, pulse length, beam or scatterer density was measured for them, and no rf sampled more coarsely than 20 samples a period (4 or 8 samples a period, for example). A level at D halves input content at 1 / (2 D) cycles per sample and removes most of it above 2 / (3 D) (specification, Decimation), so coarser rf needs levels whose decimation keeps its band.

Every accuracy and tracking figure is measured on an inset grid, on which the true match of every kernel lies inside the frame. A kernel belongs to the inset grid when its centre is at least the largest displacement of the frame pair plus half the largest kernel of any level (in full-rate samples and lines) from every edge of the frame. A kernel whose true match runs past the edge has no correct peak in its search, so its peak is decided by the data at the edge, and the fixed-point and double paths can settle on different coarse centres there. ``tracking_rtl`` places its whole grid by this rule, for 40 samples plus 2% of half the frame axially and 3 lines laterally. ``accuracy_rtl`` keeps the reference grid, which spans the frame, and prints its figures twice: over the kernels of the inset grid, which are the targets, and over the full grid beside them. A full-grid figure is printed as a target line too, so a miss on it is listed like any other. The model check measures its inset figures on the tracking grid and its full-grid figures on the reference grid.

The mean strain target is stated for the tracking data, so it is judged on every tracking job, over the unmasked kernels of its inset grid with W 15. ``strain_windows`` runs short columns, no motion and every window, which the target does not describe. It prints the mean strain of each of its jobs without a target line and checks each against 0.1 percentage point as an ordinary test check.

Every target figure is printed as one line of the form

``target: FIGURE BUILD VALUE OP LIMIT VERDICT``

where BUILD is ``rf`` or ``bmode``, OP is ``<=`` or ``>=``, VERDICT is ``PASS`` or ``MISS``, and free text may follow. An accuracy figure carries the suffix ``_inset`` or ``_full`` for its grid.

.. list-table::
   :header-rows: 1

   * - Figure
     - Limit
     - Printed by
   * - ``job_cycles``
     - at most 2,400,000 cycles per frame pair
     - ``reference_job``
   * - ``array_busy_percent``
     - at least 70
     - ``reference_job``
   * - ``axial_rms``
     - at most 0.02 sample
     - ``accuracy_rtl``, ``model_check``
   * - ``lateral_rms``
     - at most 0.02 line
     - ``accuracy_rtl``, ``model_check``
   * - ``ncc_error``
     - at most 2^-10
     - ``accuracy_rtl``, ``model_check``
   * - ``hit_fraction``
     - at least 0.97
     - ``tracking_rtl``, ``model_check``
   * - ``strain_error_points``
     - at most 0.1
     - ``tracking_rtl``, ``model_check``
   * - ``hit_fraction_sized``
     - at least 0.97
     - ``tracking_rtl_sized``, ``model_check`` (bmode)
   * - ``strain_error_points_sized``
     - at most 0.1
     - ``tracking_rtl_sized``, ``model_check`` (bmode)

``scripts/run_tests.py`` collects the target lines of every test log, with the test name and seed as their source (``accuracy_rtl:51``), and of the model check (``model_check``). A MISS fails ``make test`` unless ``dv/tb/known_targets.list`` lists its figure, build and source with the reason and the measured figure, in which case it is reported as a known miss and must also stand in the known issues of the README. A listed entry that passes is reported so that it can be taken off the list. A run fails when a line that begins with ``target:`` does not parse or its verdict does not follow from its value, and when a source ran but did not print a listed figure or one of the figures its test must print. ``make test`` ends with a table of every target figure of both builds.

Kernels sized to the envelope's speckle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference levels hold 64 by 5 kernels, which on envelope data span only a few speckle cells. On the bmode build you would size the kernels to the envelope's speckle instead, so the bmode tracking is also measured with kernels sized by the following rule, and its figures are printed beside those of the 64 by 5 kernels.

The speckle cell is the full width at half maximum of the envelope's autocorrelation, axially in samples and laterally in lines. It is measured on the generated bmode frames of the tracking measurement, with the same generator settings, seeds and SNR, and never taken from tracking results.

The finest level's kernel spans 8 cells axially and 4 cells laterally. Its axial length is rounded up to a multiple of the coarse level's decimation, and its width is rounded up to an odd number of lines so that the kernel is centred on its line. The coarse level keeps its decimation of 4 and spans the same number of cells, so its kernel covers the same full-rate samples and the same lines as the fine kernel. The searches stay as they are, 16 level samples and 4 lines either way at the coarse level and 4 samples and 1 line at the fine level, because they already cover the largest motion. The mean window stays 64 samples.

Eight by four cells give about 32 independent samples of the speckle in each kernel, which meets the common rule of thumb of about 30 samples for a stable estimate. The standard error of a correlation coefficient estimated from n independent samples is about (1 - r^2) / sqrt(n), so at a peak correlation r of 0.9 it is about 0.034 for 32 cells, against about 0.085 for 5 cells. The axial span takes the larger share because a kernel holds at most 15 lines, and the lateral grid must leave room for the motion on a 128-line frame. Eight cells axially also keep the shear of 2% compression across the kernel to about 0.16 of a cell, so the strain itself decorrelates the kernel little, and they stay within the 256-sample kernel limit.

``model_check speckle`` prints the measurement and the kernels it gives, and ``model_check all`` makes the same measurement before its sized tracking job. On the frames of the seven tracking cases, frames A and B, the cell and the kernels are as follows, measured by ``make test`` (model check).

.. list-table::
   :header-rows: 1

   * - Measure
     - Axial
     - Lateral
   * - Speckle cell, full width at half maximum
     - 18.05 samples
     - 1.80 lines
   * - Fine kernel, 8 by 4 cells at D = 1
     - 148 samples
     - 9 lines
   * - Coarse kernel at D = 4
     - 37 level samples
     - 9 lines

``tracking_rtl_sized`` runs the six motions, seeds and SNR of ``tracking_rtl`` with these kernels and prints ``hit_fraction_sized`` and ``strain_error_points_sized``. The model check prints the same two figures for its seven cases beside the figures of the 64 by 5 kernels. Both pairs are judged against the same targets.

Peak unit rate
--------------

``near_ties`` runs each of its jobs alone, with reads answered after 8 cycles. For every job it prints the legal lags (the model's legal rectangles summed over kernels and levels), ``JOB_CYCLES`` per lag, the peak unit's span per lag, and the comparisons taken by the exact path, counted by ``exact_pairs`` in the peak unit's checker. The span runs from the first group the peak unit takes to the last peak it gives, so the first fill and the record writes are not counted. The span is checked against the specified rates: at most 3.1 cycles per lag for a job whose every row holds several full groups, and at most 18 cycles per lag for any job. Most jobs use kernels of 16 samples on one line, so the array delivers a group every cycle and the peak unit sets the pace. The rf jobs place their kernels one lag from either line end, so each row holds 128 lags.

The rf near-tie jobs use a level of 30,000 with 0 to 2 LSB of noise in frame B or in both frames, and one of them has a single lag in each row, the specified worst case. Each must take at least one exact comparison per 8 legal lags. In the bmode build a flat envelope becomes zero after the mean removal, and one envelope step of a weak texture becomes 128 after it, which moves a score far more than a near tie allows. The bmode jobs therefore use an envelope alternating between 0 and 255, which converts to plus and minus 16,320, with pairs of samples nudged by 2 outside every search window. The 256-sample mean carries each pair into the windows as single samples one unit off, so C and E change from lag to lag while the scores of one parity stay within a few units. Only lags of the same parity tie, so these jobs must take one exact comparison per 16 legal lags. Two of them use kernels of 8 lines with two pairs on each side of every line, one uses kernels of one line with eight pairs on each side, and one has a single lag in each row. Their rows hold 129 lags, so only the 18-cycle limit applies to them.

Zero-energy kernels, and kernels whose every lag has C = 0 with E > 0, must take no exact comparison and at most 2% more cycles than speckle of the same shape. On rows of full groups their span must also stay within 2% of 4 lags a cycle. A job whose scores are exactly equal at nearly every lag (noise in frame A only, or its bmode counterpart) is run and reported, and no exact comparison is required of it.

Mutants, coverage and proofs
----------------------------

``dv/mutants.tsv`` holds thirty deliberate one-line faults, drawn by ``scripts/mutants.py draw`` with ``shuf`` across the units from a fixed list of operators. ``make mutants`` applies each to a copy of the RTL and runs the row's tests in that copy one line of the test list at a time, unit testbenches first and the rest in the order of the row, and it stops at the first test that kills the fault. Any failure of a test that ran counts as a kill, the testbench's cycle watchdog included. A build error, a wall-clock time-out and a run that leaves no simulation log are no kill, and after a time-out the row goes on to its next test. A row that survives runs all of its tests. A fault that is not killed fails the target unless its row carries a waiver with a reason, and at most two rows of each table may. A waiver does not excuse a row whose line is gone, that does not build, that times out or that names a test the lists do not hold. The script prints each test's verdict and time, each row's outcome and time, and the five slowest rows.

A waiver that names an equivalence proof (a ``.eqy`` file in ``dv/formal`` or ``dv/pwb/formal``) is checked on every run. ``make mutants`` then runs that proof with eqy on the original unit against the mutated copy instead of the tests, and the row passes only when eqy proves the two equivalent. A proof that finds a difference, or gives no answer within 15 minutes, fails the target, and the fault must then be killed by a test. Rows m06 and m14 set the reset value of a done flag of the sub-sample divide stage to one. ``ill_ste_subpix_done.eqy`` compares the two sub-sample units from the reset state, found by simulating one reset cycle. The stage's valid and done flags are left unmatched, so they keep their reset values and are carried into every partition that reads them. Every other signal is matched by name and proved whole, with the other matched signals as cut points, which gives 173 partitions. eqy's ``sat`` strategy proves each of them by temporal induction over loop-free paths up to a depth of 5, and ``abc pdr`` takes any partition that induction leaves open. Each proof takes about 20 s of CPU time and under two minutes on a loaded machine. The earlier configuration, one partition of the whole unit under ``abc pdr``, took 17 minutes of CPU time and 40 minutes on the same machine. As a check of the flow, the same configuration finds a fault in the stage's valid flag (reset to one) not equivalent in under a minute.

``make coverage`` runs the same tests under Verilator and reports line and branch coverage of the RTL, against 90%, and the cover points of ``dv/checkers/ill_ste_cover.sv``. The same run measures the beamformer from its own tests and unit testbenches, and each block is merged, reported and judged on its own runs, so the target fails when either block is below 90% of its lines or of its branches (the beamformer's cover points are in doc/pwb_verification.rst). Every testbench is built once for all its tests, the builds and runs of both blocks share ``COV_JOBS`` jobs, and a build that is current in the build folder is not repeated. The report names the runs that hit each cover point. Every cover point must be hit by some test or waived in ``dv/coverage_exclusions.txt`` by a line ``cover:NAME`` followed by the reason, and none is waived. The target fails for a missed point that is not waived, for a waiver of a point that is hit or does not exist, and for a point of the file with no count in the merged data.

Verilator runs each test on the seed of its line, but it draws a different random stream from that seed than the simulator does, because the testbench takes its random numbers from ``$urandom`` and each simulator has its own generator. A coverage run is therefore another random case of the test rather than a rerun, and a known failure need not repeat there. For this reason ``write_error_presented`` (bmode, seed 24) and ``strain_windows`` (bmode, seed 370) were found to fail in the simulator and pass under Verilator. The former test passed without its case whenever no two write bursts were outstanding, which happened only in the Verilator run, and its memory now drives the case instead. The strain result depends on the speckle frames, which the stream sets. With the test as it then stood, two short columns missed 0.1 percentage point in the simulator (0.112 and 0.128), while under Verilator the worst column reached 0.0996. Neither difference was a race or an unknown value, since every record matched the model bit for bit in both simulators. The coverage report notes this when a known failure passes.

``make formal`` runs every task of the ``.sby`` files in ``dv/formal`` with SymbiYosys on ``FORMAL_JOBS`` jobs (4 by default) and prints each task's verdict, time and properties. Each harness wraps one unit or a few at small sizes and stands in for the rest of the engine with assumptions, which the neighbouring unit's checker asserts in simulation. An unbounded proof (``abc pdr``) holds in every reachable state. A bounded proof holds only for the stated number of cycles from reset, and its cover task shows what happens within that depth. A task that fails, times out (1,200 s) or ends with no answer fails the target. Every property is also a concurrent assertion in the bound checker of its unit, so it is checked in every simulation as well.

.. list-table::
   :header-rows: 1

   * - Harness
     - Units
     - Properties
     - Proof
   * - ``ill_fifo``
     - FIFO
     - count, no word lost, duplicated or reordered, ready when not full, drained within its depth
     - unbounded at depths 2, 4 and 8 in flops, unbounded at depths 4 and 8 on the RAM path, bounded to 12 cycles at depth 64 with the real RAM wrapper
   * - ``ill_ste_queue``
     - job queue
     - count, halt, jobs started once and in order
     - unbounded
   * - ``ill_ste_progress``
     - job queue, sequencer job control
     - a waiting job starts at most one cycle after the engine goes idle, unless the queue is halted
     - unbounded
   * - ``ill_dma_rd``
     - read requests
     - bursts within 4 KB and 16 beats, 16 reads outstanding at most, requests follow the descriptors
     - unbounded
   * - ``ill_ste_dma_abort``
     - DMA
     - no new AR or AW after an error, every owed W beat presented with WSTRB zero, R and B always accepted, and AR, AW and W held until accepted
     - unbounded
   * - ``ill_ste_tile_own``
     - tile fetch, correlation array walk
     - the fill and the array never own one half at once, no write to a half under a read or its waiting words, a half released only after its last read word returned and never read again before it is refilled
     - unbounded, rf and bmode
   * - ``ill_ste_records``
     - strain estimator, record writer
     - one record per result in raster order, each in its own lane of the W channel, nothing lost or duplicated
     - bounded, 22 cycles for the estimator and 15 cycles for the writer

The proofs leave the following open, and simulation covers it:

- The RAM-backed FIFO is proven unbounded only at depths 4 and 8, where the RAM wrapper is replaced by a model of its contract (a one-cycle read into a held output, and the old word for a read of the address written in the same cycle), because the wrapper builds no register file below 64 words. The FIFO at depth 64 with the real wrapper and its 64x64 register file is proven for 12 cycles, which leaves the wrap of its pointers and its drain-within-depth property to simulation. The RAM proofs follow one bit of every word, which covers every bit because the FIFO moves each bit on a lane of its own.
- The ownership harness models the kernel descriptor stage and the pyramid writer by their rules, not their RTL. The descriptor stage passes a tile's kernels on only after both fills of its half are done (``kdesc_after_fills`` in the sequencer checker), and the writer fills in descriptor order and reports each fill done after its last write. Tiles hold one or two kernels of short walks. A read whose words still wait when a flush comes is not checked, because the flush clears the array's stage valids and the words are never used.
- The abort harness compares two bits of the write data, one in each record lane, because every data bit of the W register is loaded under one enable. It assumes a slave that answers only outstanding bursts and a flush only when the unit is quiet with nothing presented, which the sequencer's rule and ``quiet_means_idle`` in the DMA checker cover.
- The record proofs are bounded. Unbounded runs of ``abc pdr`` did not converge within several minutes, because the divider's latency depends on its operands, which brings the strain arithmetic into the proof. Within 22 cycles the estimator forms its first two records, and within 15 cycles the writer writes a whole job of six records (cover tasks ``strain_cover`` and ``writer_cover``). The grid has columns of at most three kernels, a window of 3 to 7 and at most six records in the first two 4 KB pages. The scoreboards ``record_in_place`` of the strain checker and ``lower_lane_in_order`` and ``upper_lane_in_order`` of the DMA checker check every record of every simulation.
- The progress proof bounds the start of a job once the engine is idle. That a running job finishes is left to simulation.
