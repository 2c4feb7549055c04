Interface
=========

The engine is driven through a 32-bit AXI4-Lite register slave and moves frames and results through a 128-bit AXI4 master. You stage a job in the job registers, write ``SUBMIT``, and the engine checks the job, queues it, runs it and writes one 64-bit record per kernel to memory. One interrupt line reports completions, aborts, rejections and idle.

The two builds (``ill_ste_rf`` and ``ill_ste_bmode``) have the same ports and register map. They differ in the sample format they accept and in the number of pyramid levels.

Ports
-----

All signals are synchronous to ``aclk``. Widths are given for the shipped builds.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``aclk``
     - in
     - 1
     - Clock, 360 MHz target
   * - ``aresetn``
     - in
     - 1
     - Synchronous reset, active low, the ARESETn of both AXI interfaces
   * - ``s_axil_aw*``
     - in/out
     - addr 12
     - ``awaddr``, ``awprot``, ``awvalid``, ``awready``
   * - ``s_axil_w*``
     - in/out
     - data 32
     - ``wdata``, ``wstrb`` (4), ``wvalid``, ``wready``
   * - ``s_axil_b*``
     - out/in
     - resp 2
     - ``bresp``, ``bvalid``, ``bready``
   * - ``s_axil_ar*``
     - in/out
     - addr 12
     - ``araddr``, ``arprot``, ``arvalid``, ``arready``
   * - ``s_axil_r*``
     - out/in
     - data 32
     - ``rdata``, ``rresp``, ``rvalid``, ``rready``
   * - ``m_axi_ar*``
     - out/in
     - addr 40
     - ``arid`` (4), ``araddr``, ``arlen`` (8), ``arsize`` (3), ``arburst`` (2), ``arcache`` (4), ``arprot`` (3), ``arvalid``, ``arready``
   * - ``m_axi_r*``
     - in/out
     - data 128
     - ``rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid``, ``rready``
   * - ``m_axi_aw*``
     - out/in
     - addr 40
     - ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awcache``, ``awprot``, ``awvalid``, ``awready``
   * - ``m_axi_w*``
     - out/in
     - data 128
     - ``wdata``, ``wstrb`` (16), ``wlast``, ``wvalid``, ``wready``
   * - ``m_axi_b*``
     - in/out
     - resp 2
     - ``bid``, ``bresp``, ``bvalid``, ``bready``
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled cause is pending

The master issues INCR bursts of 16-byte beats (``arsize`` and ``awsize`` 4) with ID 0, ``arcache`` and ``awcache`` 4'b0011 and ``arprot`` and ``awprot`` 0. Every burst address is 16-byte aligned, every burst has at most 16 beats and no burst crosses a 4 KB boundary. At most 16 read bursts and 16 write bursts are outstanding. Read data returns in order because every read uses ID 0. The slave ignores ``awprot``, ``arprot`` and ``wstrb``, and always answers OKAY.

Registers
---------

Offsets are bytes from the slave's base. Unlisted offsets read as zero and ignore writes. The control registers are:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x53544531
   * - 0x004
     - ``BUILD``
     - RO
     - [0] bmode build, [3:2] maximum levels, [8:4] array lanes
   * - 0x008
     - ``CTRL``
     - WO
     - [0] ``RESUME``, [1] ``FLUSH``; write 1 to act, reads as 0
   * - 0x00C
     - ``SUBMIT``
     - RW
     - Write: check and queue the staged job. Read: [3:0] entry code of the last submit
   * - 0x010
     - ``STATUS``
     - RO
     - [0] busy, [1] halted, [2] entry check running, [7:4] jobs in the queue (0 to 8, the running job included), [11:8] entry code of the last submit
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - [0] done, [1] abort, [2] reject, [3] idle
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - Same bits as ``IRQ_STATUS``
   * - 0x01C
     - ``COMPLETION``
     - RO
     - Last completed job: [15:0] tag, [17:16] outcome (0 none, 1 done, 2 aborted), [19:18] error response, [20] error on write
   * - 0x020
     - ``DONE_COUNT``
     - RO
     - Jobs completed since reset, done or aborted, wrapping
   * - 0x024
     - ``ERR_ADDR_LO``
     - RO
     - Address of the failing burst, bits 31:0
   * - 0x028
     - ``ERR_ADDR_HI``
     - RO
     - Address of the failing burst, bits 39:32
   * - 0x02C
     - ``VERSION``
     - RO
     - [15:8] major, [7:0] minor release number, 0x0100 for release 1.0
   * - 0x030
     - ``JOB_CYCLES``
     - RO
     - Cycles of the current or last job
   * - 0x034
     - ``BUSY_CYCLES``
     - RO
     - Correlation array busy cycles of the current or last job
   * - 0x038 to 0x040
     - ``LEVELn_CYCLES``
     - RO
     - Cycles of level n (n = 0, 1, 2) of the current or last job

``STATUS`` busy is set from the cycle a job starts until it completes. Unused register bits read as zero, and address bits 1:0 are not decoded. The counters are cleared when a job starts, count while it runs and hold their values after it completes. A busy cycle is one in which the correlation array's lanes take a new beat.

The job registers stage the next job. They are read-write, keep their values after a submit, and are copied into the queue when the job is accepted:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x100, 0x104
     - ``FRAME_A_LO``, ``_HI``
     - Byte address of frame A, the reference frame ([7:0] of ``_HI``)
   * - 0x108, 0x10C
     - ``FRAME_B_LO``, ``_HI``
     - Byte address of frame B, the search frame
   * - 0x110
     - ``STRIDE``
     - [23:0] bytes between line starts, the same for both frames
   * - 0x114
     - ``FRAME_SIZE``
     - [13:0] samples per line N, [25:16] lines L
   * - 0x118
     - ``GRID_FIRST``
     - [13:0] sample of the first centre z0, [24:16] line of the first centre x0
   * - 0x11C
     - ``GRID_STEP``
     - [13:0] sample spacing dz, [24:16] line spacing dx
   * - 0x120
     - ``GRID_COUNT``
     - [8:0] kernels along depth nz, [24:16] kernels along lines nx
   * - 0x124
     - ``JOB_MODE``
     - [1:0] levels, [8] sample format (0 rf, 1 bmode)
   * - 0x128
     - ``STRAIN``
     - [4:0] window W in kernels, [31:16] NCC threshold, signed Q1.15
   * - 0x12C
     - ``BMODE_MEAN``
     - [8:0] mean window M in samples, the length of the local mean removed from each envelope sample (bmode build)
   * - 0x130, 0x134
     - ``RESULT_LO``, ``_HI``
     - Byte address of record 0
   * - 0x138
     - ``TAG``
     - [15:0] returned in ``COMPLETION``
   * - 0x140 + 0x10 n
     - ``LEVELn_KERNEL``
     - [8:0] kernel length Ka, [19:16] kernel lines Kl, [25:24] log2 of the decimation D
   * - 0x144 + 0x10 n
     - ``LEVELn_SEARCH``
     - [6:0] axial search Sa, [19:16] lateral search Sl

Level 0 runs first and is the coarsest. With three levels, level 2 is the finest and its results become the records. Any order of D values is legal.

Every register resets to zero. A read and a write accepted in the same cycle are independent, and a read of a register that is written in the same cycle returns the value before the write. The slave takes one write at a time and one read at a time. A write is answered before the next write is accepted.

Jobs and the entry check
------------------------

A write to ``SUBMIT`` starts the entry check on the staged fields. The check takes a few cycles and its write response is held until it ends, so no staging write can change a field during the check. ``STATUS`` reads are served meanwhile. The check applies the rules below in order and reports the first that fails. A rejected job is not queued, sets the reject interrupt cause and leaves its code in ``SUBMIT`` and ``STATUS``. An accepted job reports code 0.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - The job is rejected when
   * - 1
     - ``QUEUE_FULL``
     - eight jobs are in the queue, the running job included, when the check ends. A job that completes in that cycle still counts
   * - 2
     - ``FORMAT``
     - the sample format is not the build's (bmode in the rf build, rf in the bmode build)
   * - 3
     - ``FRAME_SIZE``
     - L is 0 or above 512, or N is below 8 or above 8,192
   * - 4
     - ``ALIGN``
     - the result base is not a multiple of 8, or in the rf build a frame base or the stride is odd
   * - 5
     - ``STRIDE``
     - the stride is below N times the sample size (2 bytes rf, 1 byte bmode)
   * - 6
     - ``ADDRESS``
     - a frame (base + (L - 1) stride + N times the sample size) or the records (base + 8 nz nx, with the raw 9-bit counts) end beyond 2^40. The ends are exclusive, so an end of exactly 2^40 is legal
   * - 7
     - ``GRID_COUNT``
     - nz or nx is 0 or above 256, or nz nx is above 8,192
   * - 8
     - ``GRID_RANGE``
     - z0 + (nz - 1) dz is above N - 1, x0 + (nx - 1) dx is above L - 1, or a spacing is 0 while its count is above 1
   * - 9
     - ``LEVEL_COUNT``
     - the level count is 0 or above the build's maximum (3 rf, 2 bmode)
   * - 10
     - ``KERNEL``
     - a used level has Ka outside 8 to 256 or Kl outside 1 to 15
   * - 11
     - ``SEARCH``
     - a used level has Sa above 64 or Sl above 8
   * - 12
     - ``STRAIN``
     - W is outside 3 to 31
   * - 13
     - ``MEAN_WINDOW``
     - in the bmode build, M is not a power of two from 16 to 256

Fields of unused levels are not checked. The NCC threshold and the tag accept every value, and the rf build ignores ``BMODE_MEAN``. Because every register resets to zero, software must write ``BMODE_MEAN`` before the first bmode job.

The queue holds eight jobs, the running job included, which keeps its entry until it completes. Jobs run in submit order. When the engine is idle and not halted it starts the oldest queued job in the cycle after it is queued.

Completion and errors
---------------------

A job completes when its last record's write response has been received. ``COMPLETION`` then takes its tag with outcome 1 and zero error fields, ``DONE_COUNT`` increments and the done cause is set. When the queue is empty after a completion, done or aborted, the idle cause is set too. ``ERR_ADDR`` changes only on an abort.

Any read or write response other than OKAY aborts the job. From that cycle the master issues no new read or write burst. A request or write beat whose valid is already asserted stays unchanged until it is accepted and counts as issued before the error. Every write beat still owed for a burst whose address was issued before the error and that was not yet presented is sent with ``wstrb`` zero, so no byte of memory changes after the error. Every outstanding read beat and write response is accepted. When the master has nothing outstanding, ``COMPLETION`` takes the tag with outcome 2, the response and direction of the first error, ``ERR_ADDR`` takes the address of the burst that carried it, ``DONE_COUNT`` increments, the abort cause is set (the done cause is not) and the queue halts. Records written before the error stay in memory, and the aborted job's remaining records are never written. The master takes at most one read beat and one write response in a cycle, so two errors can arrive in one cycle only as a read error and a write error. When they do, the read error is the one reported, so ``COMPLETION`` shows its response and the read direction and ``ERR_ADDR`` the address of its read burst. Errors after the first are accepted and not reported.

While halted, the queued jobs stay and no job starts. Submits are still checked and queued. Writing ``RESUME`` clears the halt and the next queued job starts. Writing ``FLUSH`` discards every queued job that is not running. Discarded jobs produce no completion. ``RESUME`` and ``FLUSH`` written together flush first. Writing either while not halted is harmless, and ``FLUSH`` then drops the waiting jobs behind the running one. A job that starts in the cycle of a ``FLUSH`` counts as running and is kept. An abort and a ``RESUME`` in the same cycle leave the queue halted.

Interrupt
---------

``IRQ_STATUS`` bits are set by their events and cleared by writing 1. When an event and a clearing write meet in one cycle, the bit stays set. ``irq`` is a registered OR of ``IRQ_STATUS`` and ``IRQ_ENABLE``, so it follows them by one cycle.

Records
-------

Record k is written at the result base plus 8 k, where k = ix nz + iz for the kernel in grid column ix and depth row iz, so records follow depth first within a column. Exactly one record is written per kernel.

The record area must not overlap either frame of its own job. The frames are read while records are written, so an overlap gives undefined records. No entry rule checks it.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 63:44
     - Axial displacement
     - Signed, full-rate samples, 8 fractional bits
   * - 43:30
     - Lateral displacement
     - Signed, lines, 8 fractional bits
   * - 29:14
     - Peak NCC
     - Signed Q1.15
   * - 13:3
     - Axial strain
     - Signed, 2^-12 per LSB
   * - 2
     - Zero-energy flag
     - The reference kernel is all zero
   * - 1
     - Edge flag
     - The peak lies on the edge of the legal lag window, or the window is empty
   * - 0
     - Strain mask flag
     - The strain field is not a valid estimate and reads 0

The values are defined bit for bit in the specification. A displacement of +1.0 sample means the speckle in frame B lies one sample deeper than in frame A.

Reset
-----

``aresetn`` is the ARESETn of both AXI interfaces and must be asserted together with the interconnect and the memory behind the master, as AXI requires, so no transaction is owed across it. Reset clears every register, the queue, the halt, the counters and every valid bit inside the engine. While ``aresetn`` is low every ``valid`` and ``ready`` output is low and ``irq`` is low, in the first cycle of reset too. The first transfer after reset ends, in the cycle after ``aresetn`` rises, is served normally. There is one clock and one reset, so no part of the engine is reset alone.
