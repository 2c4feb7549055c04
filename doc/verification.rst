Verification
============

The engine is verified against one transaction-level C model (``dv/model``), written from this specification. A job goes in as its register image and the frames in memory, and the model returns the records, the per-kernel displacement, NCC and flags, and a double-precision path with the same geometry for the accuracy targets. The fixed-point path must match the RTL bit for bit. A seeded speckle generator makes the test frames from point scatterers, a Gaussian-windowed pulse and known affine motion, and an envelope path with log compression makes bmode frames. ``scripts/ncc_crosscheck.py`` checks the double path against an NCC built on ``scipy.signal.correlate``.

Testbenches
-----------

The top-level testbench (``dv/tb``) drives the register slave, serves the master from an AXI4 memory with random latency, per-channel backpressure, error injection, a long write stall and an optional single in-order queue for reads and writes, and resets the memory with the engine. The scoreboard computes every job's records with the model at submit time and compares every record in memory bit for bit. It also checks that no byte outside the record area changes, that every record is written exactly once and in order, that no byte changes after an error response, that ``|NCC|`` never exceeds 32,768, that sub-sample offsets lie in (-0.5, 0.5], and that the integer peak is the exact maximum over the legal window. A cycle watchdog ends a hung test.

The correlation array and the peak unit also have their own testbenches (``dv/unit/corr``, ``dv/unit/peak``) with reference code written from this specification, and ``dv/unit/common`` checks the FIFO, skid buffer, RAM wrappers and divider. Concurrent assertions in ``dv/checkers`` are bound to every unit and check its handshakes, queues and invariants in every test.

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
   * - ``kernel_one_line``, ``kernel_limits``, ``search_limits``, ``decimation``
     - Kl = 1, Ka of 8 and 256, searches of 0 and the maximum in each axis, every D
   * - ``edge_clip``, ``outside_window``, ``single_lag``
     - Kernels clipped at every edge, empty legal rectangles, single-lag axes after full ranges
   * - ``zero_energy``, ``identical_frames``, ``exact_ties``, ``peak_rows``
     - Zero-energy kernels and lags, NCC saturation, ties, peaks in the first, middle and last rows
   * - ``largest_frame``, ``large_fifo``, ``back_to_back``
     - The largest frame with the smallest kernel, the largest kernel and search, jobs of different sizes back to back
   * - ``stall_small_groups``, ``write_stall_long``, ``backpressure``, ``shared_queue``
     - One-beat groups with a stalled write channel, stalls of thousands of cycles, random backpressure, one shared memory queue
   * - ``read_error``, ``write_error``, ``write_error_presented``, ``error_range``
     - Read and write errors in mid-job, with memory compared before and after the error
   * - ``reset_traffic``, ``random_start``
     - Reset in mid-traffic with an access in the first cycle after it, and a start from random register contents
   * - ``strain_windows``
     - Every strain window from 3 to 31 on columns of 1 to 40 kernels, masks at the top, middle and bottom of columns, a saturating slope, and the mean strain of a uniform compression
   * - ``reference_job``, ``accuracy_rtl``, ``tracking_rtl``
     - The three targets measured on the engine

Most tests also run on the bmode build (lines with ``define=ILL_TB_BMODE``).

Targets
-------

``reference_job`` runs the reference job (rf, 128 lines by 2,048 samples, 64 by 64 kernels, three levels) and prints the engine's cycle and busy counters against the targets. Its memory answers reads after 40 cycles and write responses 20 cycles after the last beat, at one beat per cycle with no backpressure. ``accuracy_rtl`` compares the engine's records with the model's double path, and ``tracking_rtl`` measures tracking on a grid set inside the frame by the largest motion plus half a kernel, printing every miss. The model's ``model_check all`` prints the same figures for both builds on its own fixed seeds. A missed target is printed as MISS and listed in the known issues of the README. It does not fail the test.

Mutants, coverage and proofs
----------------------------

``dv/mutants.tsv`` holds thirty deliberate one-line faults, drawn by ``scripts/mutants.py draw`` with ``shuf`` across the units from a fixed list of operators. ``make mutants`` applies each to a copy of the RTL and runs its tests. A fault that builds and is not caught fails the target unless its row carries a waiver with a reason, and at most two rows may.

``make coverage`` runs the same tests under Verilator and reports line and branch coverage of the RTL and the cover points. ``make formal`` proves properties of the FIFO, the job queue and the read-burst splitter with SymbiYosys, each also written as a concurrent assertion that runs in the simulator.
