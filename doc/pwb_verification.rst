Beamformer verification
=======================

The plane-wave beamformer is verified at its ports against the C model in ``dv/pwb/model``, which is written from the beamformer specification (doc/pwb_specification.rst) and the interface document (doc/pwb_interface.rst). The model computes every job's completion code, band plan, saturation count and output frame bit for bit. The testbench in ``dv/pwb/tb`` never looks inside the block: it drives the register slave, serves the memory master and compares what reaches memory with the model.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``tb_pwb.sv``
     - Top module ``tb_pwb``: the block, the clock, the reset and the port checks during reset
   * - ``ill_pwb_tb_pkg.sv``
     - DPI imports of the model, the job class that builds a descriptor from the layout of ``sw/ill_pwb_regs.h``, and the random job shape
   * - ``ill_pwb_tb_mem.sv``
     - AXI4 slave memory with backpressure, latency, long stalls, held channels, error injection and protocol checks
   * - ``ill_pwb_tb_axil.sv``
     - AXI4-Lite driver with a random delay on every channel
   * - ``ill_pwb_tb_env.svh``
     - Job placement, submission, completion records, memory checks, the watchdog and the verdict
   * - ``ill_pwb_tb_tests.svh``
     - The tests and their dispatch
   * - ``tests.list``
     - The tests with their seeds

The memory itself lives on the C side (``ill_pwb_dpi.c``), so the memory model, the channel-data generator and the model all see the same bytes. You select a test with ``+TEST=name`` and its random stream with ``+SEED=N``. To run one test by hand with the simulator, pass the file list, the three C files of ``dv/pwb/model`` and the top:

``-f dv/pwb/tb/tb.f dv/pwb/model/ill_pwb_model.c dv/pwb/model/ill_pwb_chan.c dv/pwb/model/ill_pwb_dpi.c --top tb_pwb +TEST=smoke +SEED=1``

Each test prints its stages, every job with its descriptor fields and the model's plan, every submit and every completion record as it goes. It ends with ``<test>: seed N, PASS`` or ``FAIL`` and the count line that the test runner reads. The first 20 failures are printed with the cycle, the job and the values expected and seen.

What is checked
---------------

Memory port
~~~~~~~~~~~

The memory model checks every burst that the master issues:

- Every burst is INCR with 16-byte beats, ID 0, cache 4'b0011 and prot 0, starts on a 16-byte boundary, has at most 16 beats and does not cross a 4 KB boundary.
- At most 16 read bursts and 16 write bursts are outstanding.
- A request or write beat holds its payload from valid until ready (concurrent assertions).
- ``WLAST`` is set on the last beat of each write burst and on no other beat. Write data may arrive before its address.
- Every read burst lies inside one descriptor or inside the 16-byte beats that hold samples k_start to k_end of one channel of one band and angle of a queued job. A read of the output, of another channel's gap, or of a sample beyond the band's recorded range fails the test.
- After an error response, no request and no write beat with a nonzero strobe may be first presented in a later cycle. A request or beat that was already waiting keeps its payload. The completion record of the aborted job may only appear once nothing is outstanding.

The memory model can hold any channel for a set number of cycles, refuse ready or valid at a set percentage, start random stalls of hundreds to thousands of cycles, add a random latency to read data and write responses, and answer a chosen read or write burst with SLVERR or DECERR from a random beat onwards. It can also hold the first read error beat and the first write error response until both are ready and present them in the same cycle. It is reset with the block.

Memory contents
~~~~~~~~~~~~~~~

Before the jobs of a test start, the testbench fills every output region and a guard band around it with a random pattern and takes a copy of the whole memory. The memory counts the writes of every byte. After the jobs complete:

- Every byte of every output line of a legal job has been written exactly once and holds the model's value.
- For an aborted job, each byte was written at most once, and each byte written holds the model's value.
- No other byte was written, and every byte outside the output lines equals the copy.

A mismatch is printed with the job, the pixel (column and row), the byte address, the expected and the written value, and the number of writes.

Registers and records
~~~~~~~~~~~~~~~~~~~~~

Each completion record is checked against the model: tag, code, saturation count, and for an abort the response and direction of the first error and ``ERR_ADDR``. For a legal job ``COMP_BUSY`` must equal A P Nz, the rows that the tap array takes, and ``COMP_CYCLES`` must be at least that. ``DONE_COUNT`` must count every record, ``BANDS`` must show the model's first band and band count, and ``SUBMIT_LO`` and ``STATUS`` must show each submit code. The driver checks that every register access is answered OKAY and that responses hold until taken.

Reset and start state
~~~~~~~~~~~~~~~~~~~~~

Concurrent assertions check that every valid and ready output and ``irq`` are low in every cycle in which ``aresetn`` is low, the first one included. Out of reset, no handshake output may be unknown. A cycle watchdog ends a test whose stage runs past its budget, with the stage's name in the message.

Tests
-----

``tests.list`` holds one line per run. A line marked ``# known:`` runs and is reported, but its failure is listed as a known issue.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``model_point``
     - The model alone: a point target images at the column and row where it lies, and the read rule accepts a descriptor and refuses an output address
   * - ``smoke``
     - One small legal job, completion seen through the interrupt
   * - ``register_map``
     - Every register's reset value, read-only and read-write bits, unlisted offsets, undecoded address bits 1:0, W1C, ``irq`` from its enable, POP of an empty FIFO, submit codes 0 and 2, the done and idle causes, ``BANDS`` and the fill counter
   * - ``one_angle``, ``sixteen_angles``
     - One steered angle; sixteen angles over ±15 degrees (g = 4)
   * - ``one_column``, ``odd_columns``
     - Nx = 1 (lane 1 idle in every pass); Nx = 7, whose last pass runs alone
   * - ``q2``
     - The p/2 column grid with 5 and 8 columns
   * - ``pitch_steering``
     - p16 = 64 with ``ROW_A`` at 32 x 2^16 and 0, and ``COL_A`` at both signs of its bound
   * - ``one_row_bands``
     - A job of one row, and a job whose plan ends in a band of one row
   * - ``largest_bands``
     - Nz = 4,096 rows ending at row 8,191 with Ns = 8,192 and F16 = 64, bands of over 500 rows
   * - ``samples_64``, ``samples_8192``
     - The smallest and largest Ns
   * - ``band_edges``
     - Bands whose bound klo lies below sample 0 (t0 > 0), so their half starts at sample 0, and bands that run past Ns - 1, at steered angles
   * - ``back_to_back``
     - Six jobs of different sizes and angle counts queued at once
   * - ``illegal_between``
     - Illegal descriptors between legal jobs; the queue goes on after each
   * - ``entry_rules``
     - Every entry rule at its bound (legal) and just beyond it (its code), rule order, and the address rule with the output's last byte at 2^40 - 1
   * - ``queue_full``
     - Eight jobs held queued and a ninth refused with submit code 1, then run
   * - ``misaligned_submit``
     - Submit code 2 at every even misalignment; nothing is read
   * - ``halt_flush``
     - Abort with jobs queued, halt, submit while halted, FLUSH, RESUME, RESUME and FLUSH together, FLUSH with a running job, both while not halted, and sweeps of RESUME across an abort, POP across a completion, FLUSH across a job start, and a submit followed at once by FLUSH
   * - ``point_targets``
     - Three point targets at known positions over three angles, bit-exact
   * - ``random_jobs``
     - Five random legal jobs per seed (1 to 4 angles, up to 9 columns and 40 rows, any q, pitch, F-number, a_min, t0, shift and weights) under random backpressure and latency
   * - ``backpressure``
     - Three jobs with 40 % ready and valid on every channel and latencies up to 60 cycles
   * - ``long_stalls``
     - Random stalls of 200 to 3,000 cycles on every channel
   * - ``write_stall``
     - The write address and data channels held for tens of thousands of cycles over two jobs
   * - ``read_error``, ``write_error``
     - SLVERR on a read burst in mid-band, DECERR on an output burst; code 15, response, direction and ``ERR_ADDR``, nothing outstanding at the record, no byte written after the error, the queue halts and RESUME runs the next job
   * - ``errors_same_cycle``
     - A read error and a write error taken in the same cycle; the read error is reported
   * - ``reset_traffic``
     - Reset in mid-traffic with the memory reset alongside, a read and a write in the first cycle after reset, reset values, then a clean job
   * - ``random_start``
     - The block starts from a random state; reset values and a clean job
   * - ``saturation``
     - Full-scale data with every weight 255 and no output shift; the saturation count
   * - ``fill_past_end``
     - Bands whose half runs past the end of the channel data
   * - ``q2_wide``
     - q = 2 with Nx = 255 and p16 = 16, the widest legal grid
   * - ``accumulator_words``
     - 0 degrees with F16 = 64 and 100 passes, where the accumulator limit in whole words sets Z = 324
   * - ``reference_write_stall``
     - The reference-size job (5 angles, 2,048 samples, 1,600 rows) with 127 columns and the write channel held, so the two lanes' writes queue and interleave
   * - ``steering_bounds``
     - ``ROW_A`` and ``COL_A`` just beyond their bounds on several angles and both q, and a job at both bounds
   * - ``reference_job``
     - The reference job (5 angles at -8 to 8 degrees, 128 channels of 2,048 samples, 128 columns, 2,048 rows, F16 = 24, a_min 2, Hann weights, speckle, output shift 5) with reads answered after 40 cycles, write responses 20 cycles after the last beat and no backpressure. It checks every output byte and prints ``COMP_CYCLES`` against at most 800,000 cycles and ``COMP_BUSY`` against at least 85 % of them, with the fill, start and stall counters and both plans
   * - ``row_fit_clipped``
     - The fit test that counts only recorded samples, on 16 rows of one angle at 45 degrees with 128 columns, p16 = 64, F16 = 8 and a_min = 64. Two jobs hold exactly one half and run as one band: the review's B8 job (Ns = 512, khi = 616 cut to sample 511) and a job with t0 = 7,013 (klo = -112, so the half starts at sample 0, and khi = 511). Two jobs one sample past the half (Ns = 513, and t0 = 7,012 with khi = 512) are refused with ``ROW_FIT``, read only their descriptors, write nothing and leave ``FILL_CYCLES`` at zero

Design review cases
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - A band whose fill would run past the end of the channel data
     - ``fill_past_end``, ``band_edges`` (the read rule refuses any beat beyond k_end)
   * - q = 2 with Nx = 255 and p16 = 16
     - ``q2_wide``
   * - 0 degrees with F16 = 64, the accumulator counted in whole words
     - ``accumulator_words``
   * - The reference-size job with a stalled write channel and an odd column count
     - ``reference_write_stall``
   * - ``ROW_A`` and ``COL_A`` beyond their bounds
     - ``steering_bounds``, ``entry_rules``
   * - B8: a job whose bound runs past the recording, although its recorded samples fit one half
     - ``row_fit_clipped``, and the model check's clipped-fit cases

Cover points
------------

The cover properties of the plan are in ``dv/pwb/checkers/ill_pwb_cover.sv``, bound to ``ill_pwb_top``, and in ``ill_pwb_cover_gen.sv``, bound to every receive generator. Both binds are in ``ill_pwb_cover_bind.sv``. The properties reach into the units for the cases that the ports do not show. ``make coverage`` counts them over every run under Verilator and fails when one of them is not hit, and none is waived. Its report names the runs that hit each point, and the beamformer's coverage folder holds the full list in ``cover_hits.txt``.

The table gives the test that is meant to reach each point. Every one was hit by that test in the coverage run, whose random stream differs from the simulator's (doc/verification.rst). Each test also prints the testbench's own cover points as it ends, and a test that exists for one of them fails when it does not reach it.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
     - Test
   * - ``job_one_band``
     - An accepted job planned as one band
     - ``smoke``
   * - ``job_several_bands``
     - An accepted job planned as several bands
     - ``largest_bands``
   * - ``band_of_one_row``
     - A pass over a band of one row
     - ``one_row_bands``
   * - ``lone_pass_lane1_masked``
     - A pass whose lane-0 column has no partner, so lane 1 is masked
     - ``one_column``
   * - ``fill_without_recorded_sample``
     - A fill whose range holds no recorded sample, which reads nothing
     - ``band_edges``
   * - ``band_crosses_sample_0``
     - A band whose klo lies below sample 0, so its half starts at sample 0
     - ``band_edges``
   * - ``band_crosses_last_sample``
     - A fill cut at sample Ns - 1, short of the half's 512 samples
     - ``fill_past_end``
   * - ``code_angles`` to ``code_row_fit``
     - Each completion code 1 to 12, one cover point per code
     - ``entry_rules``
   * - ``submit_refused_full``
     - A submit refused with code 1 on a full queue
     - ``queue_full``
   * - ``submit_refused_misaligned``
     - A submit refused with code 2
     - ``misaligned_submit``
   * - ``resume_while_halted``
     - RESUME while the queue is halted
     - ``halt_flush``
   * - ``resume_with_abort``
     - RESUME in the cycle of an abort
     - ``halt_flush``
   * - ``pop_with_completion``
     - POP in the cycle of a completion
     - ``halt_flush``
   * - ``flush_at_job_start``
     - FLUSH in the cycle in which a job starts
     - ``flush_at_start``
   * - ``flush_drops_waiting_jobs``
     - FLUSH with jobs waiting behind the oldest
     - ``halt_flush``
   * - ``access_first_cycle_after_reset``
     - A register access in the first cycle after reset
     - ``reset_traffic``
   * - ``reads_outstanding_16``
     - 16 read bursts outstanding
     - ``samples_8192``
   * - ``read_burst_split_at_4kb``
     - A read burst cut at a 4 KB boundary, with the line going on
     - ``samples_8192``
   * - ``write_burst_split_at_4kb``
     - A write burst cut at a 4 KB boundary, with the segment going on
     - ``largest_bands``
   * - ``write_other_column_follows``
     - The last burst of one column while the other column has two or more left, which then go out back to back
     - ``reference_write_stall``
   * - ``write_data_held_1000_cycles``
     - A write beat held for 1,000 cycles
     - ``write_stall``
   * - ``read_error_response``
     - A read error response
     - ``read_error``
   * - ``write_error_response``
     - A write error response
     - ``write_error``
   * - ``read_and_write_error_same_cycle``
     - A read error and a write error taken in one cycle
     - ``errors_same_cycle``
   * - ``abort_with_write_beats_owed``
     - The first error while write beats are still owed
     - ``write_error``
   * - ``half_swap_during_write_stall``
     - The tap array moving to the other channel buffer half while a write beat waits
     - ``write_stall_half_swap``
   * - ``accumulator_read_waits_for_write``
     - The compounder holding an angle's read of a word until the previous angle's write of that word has landed
     - ``sixteen_angles``
   * - ``saturated_pixel``
     - A saturated pixel
     - ``saturation``
   * - ``receive_step_0``
     - A receive generator taking step 0
     - ``one_row_bands``
   * - ``receive_step_8``
     - A receive generator taking step 8
     - ``smoke``
   * - ``apodization_index_31``
     - A tap at apodization index 31
     - ``smoke``
   * - ``apodization_index_outside``
     - A tap at index 32, outside the aperture
     - ``smoke``

Checkers and mutants
--------------------

Each unit carries a bound checker in ``dv/pwb/checkers`` with its handshake, queue and ownership rules and the invariants of the plan: every receive value equals rx64, every weight follows the index rule, no in-aperture tap of a valid lane needs a word of recorded samples outside its half, no accumulator word is written twice by one angle of a band, each entry is updated in angle order, fills and output bursts keep their shapes, and nothing is issued after an error. The valid and ready rules of every handshake come from the engine's shared checker ``dv/checkers/ill_handshake_checker.sv``, with one instance per handshake named after it (``u_row_handshake`` in the delay generator's checker, for example). The delay generator, tap array and compounder also have their own testbenches in ``dv/pwb/unit``.

``dv/pwb/mutants.tsv`` holds thirty deliberate one-line faults of the beamformer, drawn by ``scripts/mutants.py draw --block pwb`` with ``shuf`` across its seven units, and ``make mutants`` runs them as it runs the engine's. The first run left eight survivors. Four reset-value faults (rows b04, b05, b16 and b21) were then caught by new checker properties: no pass ready or row valid while the delay generator is held in reset, every bank read issued from a grant, ``irq`` low in the first cycle after reset, and a sample window empty after a reset or flush. Row b12 stalled the compounder unit test in a wait without a watchdog, and that wait now ends on a cycle count. Row b14 offered a segment with unknown fields after reset, on which the DMA checker looped until the simulator ran out of memory, and the checker now refuses such a segment. Row b23, a default of the interrupt causes that the next lines overwrite bit by bit, is proved equivalent by ``dv/pwb/formal/ill_pwb_regs_irq_set.eqy``. Row b19, the reset value of the channel buffer's read-half select, stays waived with its reason: every read loads the select before its data is used, so the reset value never reaches a window. An equivalence proof was tried with eqy on ``ill_pwb_top`` with the other five units, ``ill_pwb_taps_track``, ``ill_pwb_taps_tap`` and the memory macros as black boxes, so that the scope holds the banks' reads, the select and the 128 windows that take the read data. The select and the paths from each bank's landing flag and from the read data to the windows were left unmatched. As one partition, the proof ran out of memory before its first step (over 8 GB under ``smtbmc`` and 12 GB under ``sat``). Split at every other matched signal, it gave 2,183 partitions, and 1,013 of them were proved and none failed in the first 12 minutes. Each of the 384 partitions of a window's sample registers takes about 6 s of CPU time under ``sat``, so the whole proof would need about 45 minutes, three times the limit that ``make mutants`` gives a proof. Row b17 first reversed the step of the order unit's lane-1 transmit accumulator. That accumulator was later replaced by lane 0's term plus a per-entry offset, so the row was moved by hand to that sum, with the same fault of an adder turned into a subtractor.

Formal proofs
-------------

``make formal`` runs the beamformer's proofs in ``dv/pwb/formal`` together with the engine's, and then the exhaustive run of the receive path (``make formal-rx``). Each row gives the range that was covered and the time of one run on one core.

.. list-table::
   :header-rows: 1

   * - Check
     - What is shown
     - Range
     - Time
   * - ``rx_exhaustive`` (Verilator)
     - ``ill_pwb_isqrt`` returns round(sqrt(N)) and N - r^2 with its tag after a fixed latency. A receive generator started at any point holds the exact state, a step from the exact state at row n gives the exact state at row n + 1, and every ``rx`` equals rx64(n, d16)
     - Every row n = 0 to 8,191 and every |d16| = 0 to 8,192, that is 67,117,056 points, each started, stepped into and rounded
     - 25 s to build and 93 s to run on one core of a loaded, shared machine (119 s in all, and up to 147 s in other runs)
   * - ``ill_pwb_queue.sby``, task ``prove``
     - Jobs start in submit order. A watched job keeps its slot and starts once, from the head. A submit to a full queue is refused and queues nothing. ``FLUSH`` keeps exactly the running job, or the job that starts in its cycle, and drops every other, and the halt follows aborts and ``RESUME``. Completion records leave in completion order, every completion finds a free entry, and ``FLUSH`` leaves the records alone
     - Unbounded, k-induction at depth 8 with smtbmc. The whole register unit at its own sizes: 8 jobs of 36 bits and 8 records of 124 bits
     - 6 to 7 s
   * - ``ill_pwb_queue.sby``, task ``cover``
     - A submit refused with the watched job eighth in the queue, a watched job started after waiting, ``FLUSH`` keeping a running and a starting job and dropping a waiting one, 8 records held, a watched record popped after waiting, and ``POP`` in the cycle of a completion
     - Every cover reached by cycle 26 (depth 40)
     - 6 to 7 s
   * - ``ill_pwb_dma_abort.sby``, task ``prove``
     - After the first RRESP or BRESP other than OKAY, no AR or AW is first presented, and a request that was waiting stays unchanged until it is taken. Every write beat first presented after the error has ``wstrb`` zero, ``WVALID`` stays high while a burst whose address was presented owes beats, and ``RREADY`` and ``BREADY`` stay high until the flush. No write beat comes before its address
     - Unbounded, abc pdr. The whole DMA at its own sizes: 16 reads and 16 writes outstanding, two lane buffers of 64 beats on the RAM model ``dv/formal/ill_ram_1r1w_model.v``
     - 92 s alone, 418 s (209 s of CPU) beside other runs on a loaded machine
   * - ``ill_pwb_dma_abort.sby``, task ``cover``
     - A read error with two or more reads outstanding, a write error with beats owed, an error with a beat waiting, a beat with zero strobes after the error, AR and AW held across the error, and the flush after it
     - Every cover reached by cycle 9 (depth 40)
     - 80 to 87 s
   * - ``ill_pwb_chbuf_own.sby``, task ``prove``
     - A fill writes a half of the channel buffer only between the DMA's acceptance of the fill and its ``fill_done``, and never while the tap array owns the half, from that ``fill_done`` to the half's release. No word is written into a half that is read in the same cycle or was read in the cycle before. Every read is of a half whose fill is done and that is not yet released, and no read is issued in the cycle of its half's release. ``half_filled`` equals the array's ownership, a release comes only for a filled half, and at most two fills are in flight
     - Unbounded, abc pdr. The sequencer's fill and pass issue (``ill_pwb_seq_order``) and the tap array's pass, release and bank logic at the product's sizes, the DMA and the delay generator modelled by their rules, the tap datapath cut
     - 57 to 84 s beside other runs on a loaded machine
   * - ``ill_pwb_chbuf_own.sby``, task ``cover``
     - A fill write into one half while the other half is read, a read of a half that was released and filled again, and a release while the other half is filled
     - Every cover reached by cycle 22 (depth 30)
     - 76 s
   * - ``ill_pwb_compound_order.sby``, task ``prove``
     - The accesses of every accumulator word alternate in each lane: a word is read only after the write of the angle before has landed in an earlier cycle, and written again only after the next angle has read it, so no angle writes a word twice. A band's first write of a word also comes after the last read of the band before
     - Unbounded, k-induction at depth 3 with smtbmc. An accumulator of 8 words a lane with 4 rows a word, 1 to 8 passes, bands of 1 to 32 rows within P ceil(Z / 4) <= 8, any number of angles and bands
     - 75 to 105 s beside other runs
   * - ``ill_pwb_compound_order.sby``, task ``cover``
     - A read held by the hazard check on the watched word, a read in the cycle after the write of the angle before, and a second read of the word
     - Every cover reached by cycle 12 (depth 16)
     - 4 to 6 s

The receive path is enumerated rather than proved, because the whole legal range runs in about two minutes. The harness in ``dv/pwb/formal/rx_exhaustive`` drives ``ill_pwb_isqrt`` and two ``ill_pwb_delay_gen`` instances in one Verilator model and compares them after every cycle with 64-bit integer arithmetic. The loader takes |d16|, and a legal job reaches every magnitude up to 128 p16 = 8,192, so the offsets cover every generator of every legal job. The band planner's own square root gets radicands of the same form, with rows up to 8,191 and dmax16 at most 127 p16.

- The square root is given every radicand 64 n^2 + d16^2 of the range, one a cycle with an idle cycle after each row. Every result must leave in order, at one latency (10 cycles), with its tag, root and residual.
- The started generator loads each result into its shadow as the pass loader does (e - r), and starts a pass from it in the next cycle while the next result loads.
- The stepped generator is loaded at row 0 for every offset and stepped to row 8,191, with a bubble before every 97th row and a stall before every 194th.

After every cycle, the harness checks each generator's root, residual and nine step tests against r, e and e + 64 (2 n + 1) - (2 t + 1) r - t (t + 1) - 1, and its ``rx`` against round(4 sqrt(N)). The expected values come from integer square roots of 4 N and 64 N, not from the rounding rule of the RTL. A state that a legal pass reaches is either a start or a step from the exact state of the row before, so every receive value of every legal pass is covered. The step bases 64 (2 n + 1) - t (t + 1), one less at a pass start, come from ``ill_pwb_delay_steps``, the module that ``ill_pwb_delay`` itself instantiates. Only the loaded e - r is formed in the probe, with the pass loader's expression, so the loader's own subtraction is checked only through the receive values of the passes that the delay unit testbench samples.

The run fails on any mismatch, when any of its five counts (states and ``rx`` values of each generator, square-root results) falls short of 67,117,056, when a result comes out of order or with nothing in flight, when the harness does not build, and after 900 s. Two faults applied to copies of the RTL were caught: rounding up at a remainder equal to the floor root in ``ill_pwb_isqrt`` (15,900 mismatches, the first at n = 0 and d16 = 0), and a carry of 0 in the generator's 3 r rounding compare (737 mismatches, the first at n = 1 and d16 = 85).

The job queue and DMA harnesses drive every input of their unit freely, apart from these assumptions:

- The sequencer is ready for a job whenever none runs, and completes only the running job, as ``ill_pwb_seq`` does. The queue also keeps a job that is offered and not yet taken across a ``FLUSH``, which the interface does not describe, and this assumption keeps that case out.
- The memory holds each response until it is taken, returns read beats only while a read burst is outstanding, and answers a write only after its address and last beat. RLAST is not tied to ARLEN, so the proof also covers a memory that ends a burst early.
- The sequencer flushes the DMA only when it is quiet with nothing outstanding, sends output segments of 1 to 4,096 rows at even addresses, and asks for descriptors on 16-byte boundaries.

The watched job and the watched record are picked by an address and a tag that the solver chooses once, and the proof follows that entry through the queue, as the engine's queue proof does. A request first presented in the cycle of the error response is allowed (see Limits). Neither unit has parameters, so both harnesses run at the product's sizes. The DMA harness turns the undefined bits of part selects past a vector's end into free values, because abc takes no x bits.

In simulation the same rules run as concurrent assertions of the bound checkers. In ``ill_pwb_regs_checker.sv``, ``submit_answered``, ``full_submit_refused``, ``queue_follows_model``, ``jobs_in_submit_order``, ``records_follow_model`` and ``records_in_completion_order`` rebuild the queue and the record codes from the register writes. The checker sees a record through ``COMP_STATUS`` reads, so in simulation records are followed by their code, not their tag. In ``ill_pwb_dma_checker.sv``, ``no_read_after_error``, ``no_write_after_error``, ``owed_beats_without_strobes``, ``owed_beats_flow`` and ``responses_taken_after_error`` check the abort rule.

Faults applied to copies of the RTL each failed a proof: a ``FLUSH`` that drops the running job, a submit queued into a full queue, a submit written behind the old head, a ``POP`` lost in the cycle of a completion, a ``FLUSH`` that clears the records, a write burst issued after the error, strobes kept after the error, owed beats that wait for pixels, and a DMA that stops issuing only in the cycle after the error. A fault that leaves ``RREADY`` to the buffer's room after an error was neither found nor shown unreachable by abc pdr within 15 minutes, nor found by abc bmc3 within 19 cycles or by the ``read_error`` and ``errors_same_cycle`` tests.

The channel buffer proof joins the sequencer's issue unit and the tap array and checks the ownership rules at the channel buffer's ports, so the buffer's 32 macros are not part of it. The tap array's track, window, tap and tree instances are cut to free outputs, and so are its output queue's room and the banks' round-robin pointers. The banks then serve requests that are free in every cycle, so every read pattern of the windows is covered. Without the two cuts of the room and the pointers, the proof took about four minutes. The other units follow their interface rules in the harness:

- The DMA takes a fill while it has fewer than two in flight, writes words only into the half of its oldest fill that is not done, signals ``fill_done`` for its fills in order and drops them at ``job_flush``.
- The delay generator takes up to two passes in order and sends each as rows from its first to its last, with the pass's half and half-last flag, and holds a row until it is taken. The band plan entries are held until taken, and the job fields are free.
- A new job clears the sequencer alone, as the job start does, and only once no fill is in flight, both halves are released and no pass or row is left in the delay generator or the tap array.

The compounder proof runs ``ill_pwb_compound`` with an accumulator of 8 words a lane, from ``ILL_PWB_ACC_DEPTH`` and ``ILL_PWB_ACC_ADDR_W`` redefined in the harness, so its ``ill_ram_sp`` banks are built from flops. Their data takes no part in the proof. The rows a word stay at 4, because the word width sets the 32-bit bank slices. A model of the sequencer issues passes by the rules of the specification: bands of angles in order with the same rows, passes 0 to P - 1 in every angle, the first-angle, last-angle and last-pass flags, and P ceil(Z / 4) <= 8. P and the lane-1 columns are free but the same for every job of a run, while the rows and the number of angles change from band to band. The lane sums arrive at any time and end a pass at any row, because the words retire in the order they were issued whatever the rows. The pixel ready, ``job_flush`` and the configuration are free. The solver picks one word and one lane, and the proof follows their accesses. The invariants at the end of the harness follow the passes from the model to the compounder's current pass and every issued word through the compounder's stages, which makes the proof inductive at depth 3. abc pdr did not converge on it in six minutes, and abc bmc3 needed 42 s for 13 cycles and about three times as long for each further cycle.

In simulation the same rules run as concurrent assertions. ``ill_pwb_chbuf_checker.sv`` checks ``fill_owned_half`` (a fill writes only a half that is not filled), ``read_filled``, ``read_before_release`` and ``write_after_read_landed``. ``ill_pwb_seq_checker.sv`` checks ``fill_into_free_half``, ``release_owned``, ``fills_bounded`` and ``filled_half_complete``, which keeps a half from being filled for the array while a fill of it is in flight. ``ill_pwb_compound_checker.sv`` checks ``read_after_write_landed`` and ``write_after_read`` on every word of both banks, beside the scoreboard's ``read_after_previous_angle`` and ``write_once_per_angle``, which name the angle of each access.

Faults applied to copies of the RTL each failed these proofs: a fill issued before its half's release (``fills_within_halves`` at cycle 10), bank reads enabled without ``half_filled`` (``no_write_under_read`` and ``read_after_fill`` at cycle 14), and the compounder's hazard check relaxed from ``>=`` to ``>`` (its invariants in the inductive proof, and ``read_after_write_landed`` at cycle 5 under abc bmc3). In the simulator, on the same copies, the bank fault fires ``read_filled`` and ``write_after_read_landed`` in ``pwb_smoke`` and ``pwb_one_row_bands``, the hazard fault fires ``read_after_write_landed`` in ``unit_pwb_compound`` and ``pwb_sixteen_angles``, and a half marked filled when its fill is accepted fires ``filled_half_complete``.

Limits
------

Some same-cycle rules of the interface cannot be aimed at from the ports, because the cycle of a completion, an abort or a job start is internal. The ``halt_flush`` sweeps measure the interrupt's delay on a first run and then land the control write over a window of cycles around the event. Each outcome is checked against what the interface allows for the order it implies, and a sweep that never lands on the event side that the rule describes fails. A submit and a FLUSH cannot meet in one cycle at the ports, because the slave takes one write at a time; the test sends them back to back.

A request first presented in the same cycle as the error response is allowed, because the master can only react in the next cycle. Every later one fails the test.
