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

A concurrent assertion checks that every valid and ready output and ``irq`` are low in every cycle in which ``aresetn`` is low, the first one included. Out of reset, no handshake output may be unknown. A cycle watchdog ends a test whose stage runs past its budget, with the stage's name in the message.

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

Each test prints the cover points it hit. A test that exists for a cover point also checks that it reached it, and fails otherwise.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hit by
   * - One band, several bands, a band of one row
     - ``smoke``, ``largest_bands``, ``one_row_bands``
   * - Every completion code 1 to 12
     - ``entry_rules``
   * - Submit codes 1 and 2
     - ``queue_full``, ``misaligned_submit``, ``register_map``
   * - Saturated pixels
     - ``saturation``
   * - Read error, write error, both in one cycle
     - ``read_error``, ``write_error``, ``errors_same_cycle``
   * - RESUME on both sides of an abort, POP near a completion, FLUSH keeping and dropping a starting job
     - ``halt_flush``
   * - An access in the first cycle after reset
     - ``reset_traffic``
   * - Write channel held while data waits, long stalls, backpressure
     - ``write_stall``, ``reference_write_stall``, ``long_stalls``, ``backpressure``

Checkers and mutants
--------------------

Each unit carries a bound checker in ``dv/pwb/checkers`` with its handshake, queue and ownership rules and the invariants of the plan: every receive value equals rx64, every weight follows the index rule, no in-aperture tap of a valid lane needs a word of recorded samples outside its half, no accumulator word is written twice by one angle of a band, each entry is updated in angle order, fills and output bursts keep their shapes, and nothing is issued after an error. The delay generator, tap array and compounder also have their own testbenches in ``dv/pwb/unit``.

``dv/pwb/mutants.tsv`` holds thirty deliberate one-line faults of the beamformer, drawn by ``scripts/mutants.py draw --block pwb`` with ``shuf`` across its seven units, and ``make mutants`` runs them as it runs the engine's. The first run left eight survivors. Four reset-value faults (rows b04, b05, b16 and b21) were then caught by new checker properties: no pass ready or row valid while the delay generator is held in reset, every bank read issued from a grant, ``irq`` low in the first cycle after reset, and a sample window empty after a reset or flush. Row b12 stalled the compounder unit test in a wait without a watchdog, and that wait now ends on a cycle count. Row b14 offered a segment with unknown fields after reset, on which the DMA checker looped until the simulator ran out of memory, and the checker now refuses such a segment. Row b23, a default of the interrupt causes that the next lines overwrite bit by bit, is proved equivalent by ``dv/pwb/formal/ill_pwb_regs_irq_set.eqy``. Row b19, the reset value of the channel buffer's read-half select, is waived with its reason: every read loads the select before its data is used, and a proof would need the tap array's read timing. Row b17 first reversed the step of the order unit's lane-1 transmit accumulator. That accumulator was later replaced by lane 0's term plus a per-entry offset, so the row was moved by hand to that sum, with the same fault of an adder turned into a subtractor.

Limits
------

Some same-cycle rules of the interface cannot be aimed at from the ports, because the cycle of a completion, an abort or a job start is internal. The ``halt_flush`` sweeps measure the interrupt's delay on a first run and then land the control write over a window of cycles around the event. Each outcome is checked against what the interface allows for the order it implies, and a sweep that never lands on the event side that the rule describes fails. A submit and a FLUSH cannot meet in one cycle at the ports, because the slave takes one write at a time; the test sends them back to back.

A request first presented in the same cycle as the error response is allowed, because the master can only react in the next cycle. Every later one fails the test.
