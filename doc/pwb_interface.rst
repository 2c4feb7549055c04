Beamformer interface
====================

The plane-wave beamformer turns the channel data of a set of plane-wave transmits into one coherently compounded RF frame. You write a job descriptor to memory and its address to ``SUBMIT_LO``. The block fetches the descriptor, checks it, reads the channel data of every angle band by band, and writes the compounded frame as 16-bit signed samples, one line per image column. A completion record is kept for every job, and one interrupt line reports completions, aborts and refused submits.

Every computed value is defined in the beamformer specification (doc/pwb_specification.rst). Widths, offsets and codes are in ``rtl/ill_pwb_defs.vh``, and software includes ``sw/ill_pwb_regs.h``.

Ports
-----

All signals are synchronous to ``aclk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Meaning
   * - ``aclk``
     - 1
     - in
     - Clock, 360 MHz target
   * - ``aresetn``
     - 1
     - in
     - Synchronous active-low reset, the ARESETn of both AXI interfaces
   * - ``m_axi_ar*``
     - id 4, addr 40, len 8, size 3, burst 2, cache 4, prot 3
     - out
     - AXI4 read address channel
   * - ``m_axi_r*``
     - id 4, data 128, resp 2, last 1
     - in
     - AXI4 read data channel
   * - ``m_axi_aw*``
     - as ``ar*``
     - out
     - AXI4 write address channel
   * - ``m_axi_w*``
     - data 128, strb 16, last 1
     - out
     - AXI4 write data channel
   * - ``m_axi_b*``
     - id 4, resp 2
     - in
     - AXI4 write response channel
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - addr 12, data 32, strb 4, prot 3, resp 2
     - in/out
     - AXI4-Lite register slave
   * - ``irq``
     - 1
     - out
     - Interrupt, active high, level

The master issues INCR bursts of 16-byte beats (``arsize`` and ``awsize`` 4) with ID 0, cache 4'b0011 and prot 0. Every burst address is 16-byte aligned, every burst has at most 16 beats, and no burst crosses a 4 KB boundary. At most 16 read bursts and 16 write bursts are outstanding. Reads never wait for writes. The slave ignores ``awprot``, ``arprot`` and ``wstrb`` and always answers OKAY.

Registers
---------

Offsets are bytes from the slave's base. Unlisted offsets read as zero and ignore writes, unused bits read as zero, and address bits 1:0 are not decoded.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x5057_4231
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0000_0010
   * - 0x008
     - ``CTRL``
     - WO
     - bit 0 ``RESUME``, bit 1 ``FLUSH``, bit 2 ``POP``. Writing 1 acts once. Reads as zero.
   * - 0x00C
     - ``SUBMIT_LO``
     - RW
     - A write submits the descriptor at {``SUBMIT_HI``, written value}. A read returns the last submit code in bits 1:0.
   * - 0x010
     - ``SUBMIT_HI``
     - RW
     - Address bits 39:32 of the next submit, bits 7:0
   * - 0x014
     - ``STATUS``
     - RO
     - bit 0 busy, bit 1 halted, bit 2 checking, bits 7:4 queued jobs (running job included), bits 11:8 completion records held, bits 13:12 last submit code
   * - 0x018
     - ``IRQ_STATUS``
     - RW1C
     - bit 0 done, bit 1 abort, bit 2 refused, bit 3 idle
   * - 0x01C
     - ``IRQ_ENABLE``
     - RW
     - bits 3:0, one per cause
   * - 0x020
     - ``COMP_TAG``
     - RO
     - Tag of the oldest completion record
   * - 0x024
     - ``COMP_STATUS``
     - RO
     - bits 3:0 code, bits 5:4 error response, bit 6 error on a write, bit 31 a record is held
   * - 0x028
     - ``COMP_SATURATED``
     - RO
     - Output pixels that saturated
   * - 0x02C
     - ``COMP_CYCLES``
     - RO
     - Cycles the job was busy
   * - 0x030
     - ``COMP_BUSY``
     - RO
     - Cycles in which the tap array took a row
   * - 0x034
     - ``DONE_COUNT``
     - RO
     - Jobs completed since reset, wrapping
   * - 0x038, 0x03C
     - ``ERR_ADDR_LO``, ``ERR_ADDR_HI``
     - RO
     - Address of the burst that carried the error of the latest abort, bits 31:0 and 39:32. It is not part of a completion record, so it can belong to a later job than the oldest record.
   * - 0x040
     - ``FILL_CYCLES``
     - RO
     - Cycles of the running or last job in which a fill was in progress
   * - 0x044
     - ``START_CYCLES``
     - RO
     - Cycles in which a filled half waited for a pass start
   * - 0x048
     - ``STALL_CYCLES``
     - RO
     - Cycles in which the tap array held a row because the compounder or the output could not take it
   * - 0x04C
     - ``BANDS``
     - RO
     - bits 12:0 rows of the first band, bits 28:16 bands of the running or last accepted job

The completion registers show the oldest record of an 8-entry completion FIFO, and writing ``POP`` removes it. A record holds the tag, the status, the saturation count, the cycles and the busy cycles. When the FIFO is empty, ``COMP_STATUS`` bit 31 is zero and the other completion registers read as zero. A ``POP`` of an empty FIFO is ignored. The counters at 0x040 to 0x04C are cleared when a job starts and hold their values after it completes.

Every register resets to zero except ``ID`` and ``VERSION``. The slave takes one write at a time and one read at a time, and a read and a write accepted in the same cycle are independent. A read of a register that changes in the same cycle returns the value before the change.

Descriptor
----------

A descriptor is 384 bytes at a 16-byte aligned address, little-endian 32-bit words. Reserved bits and words are ignored.

.. list-table::
   :header-rows: 1

   * - Offset
     - Field
     - Bits
     - Meaning
   * - 0x000
     - ``TAG``
     - 31:0
     - Returned in the completion record
   * - 0x004
     - ``MODE``
     - 4:0 angles A, 8 q = 2, 19:16 output shift sh
     - Angles 1 to 16, column grid p/q, output shift 0 to 15
   * - 0x008, 0x00C
     - ``CH_BASE``
     - 31:0, 7:0
     - Byte address of sample 0 of channel 0 of angle 0
   * - 0x010
     - ``CH_LINE_STRIDE``
     - 23:0
     - Bytes from one channel's line to the next
   * - 0x014
     - ``CH_ANGLE_STRIDE``
     - 31:0
     - Bytes from one angle's data to the next
   * - 0x018
     - ``SAMPLES``
     - 13:0
     - Samples per channel Ns
   * - 0x01C
     - ``T0``
     - 19:0
     - Acquisition start t0 in T/64
   * - 0x020
     - ``PITCH``
     - 6:0
     - Pitch p16 in 1/16 sample lengths
   * - 0x024
     - ``X_FIRST``
     - 13:0
     - Position of column 0, x_first16, in 1/16 sample lengths
   * - 0x028
     - ``COLUMNS``
     - 8:0
     - Columns Nx
   * - 0x02C
     - ``ROWS``
     - 12:0 first row n_first, 28:16 rows Nz
     - Rows n_first to n_first + Nz - 1
   * - 0x030
     - ``APERTURE``
     - 6:0 F16, 22:16 a_min
     - F-number in 1/16, minimum half-aperture in pitches
   * - 0x040, 0x044
     - ``OUT_BASE``
     - 31:0, 7:0
     - Byte address of row n_first of column 0
   * - 0x048
     - ``OUT_STRIDE``
     - 23:0
     - Bytes from one output line (column) to the next
   * - 0x060 to 0x07F
     - ``APOD``
     - byte j
     - Apodization weight j, unsigned
   * - 0x080 + 16 a
     - ``ORIGIN`` of angle a
     - 31:0
     - Signed, T/64 with 8 fractional bits
   * - 0x084 + 16 a
     - ``ROW_A`` of angle a
     - 31:0
     - Signed, T/64 per row with 16 fractional bits
   * - 0x088 + 16 a
     - ``COL_A`` of angle a
     - 31:0
     - Signed, T/64 per column with 16 fractional bits

Channel data of angle a, channel i, sample k is the 16-bit signed sample at ``CH_BASE`` + a ``CH_ANGLE_STRIDE`` + i ``CH_LINE_STRIDE`` + 2 k. The strides are unsigned. Angles beyond A are not read. Software rounds ``ORIGIN``, ``ROW_A`` and ``COL_A`` to the nearest value of their resolution.

The output lines must not overlap the channel data, the descriptor or another job's output. Channel data is read band by band while output is written, so an overlap gives an undefined frame. No rule checks it.

Submits and the entry check
---------------------------

A write to ``SUBMIT_LO`` is checked at once and answered with one of these submit codes, which ``SUBMIT_LO`` and ``STATUS`` then show:

.. list-table::
   :header-rows: 1

   * - Code
     - Meaning
   * - 0
     - Accepted and queued
   * - 1
     - Refused, the queue holds 8 jobs
   * - 2
     - Refused, the descriptor address is not 16-byte aligned

A refused submit sets the refused interrupt cause and queues nothing. Jobs run in submit order. A job starts when it is the oldest queued job, no job runs, the queue is not halted and the completion FIFO has a free entry. The running job keeps its queue entry until it completes.

A starting job first reads its descriptor and applies the rules below in order. The first rule that fails gives the completion code, and the job completes at once with that code and a saturation count of zero. Nothing else is read or written for it, no interrupt other than done (and idle) is raised, and the queue goes on. ``STATUS`` checking is set from the job's start until the check ends.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - The job is illegal when
   * - 1
     - ``ANGLES``
     - A is 0 or more than 16
   * - 2
     - ``SAMPLES``
     - Ns is below 64 or above 8,192
   * - 3
     - ``ALIGN``
     - ``CH_BASE``, ``CH_LINE_STRIDE``, ``CH_ANGLE_STRIDE``, ``OUT_BASE`` or ``OUT_STRIDE`` is odd
   * - 4
     - ``PITCH``
     - p16 is below 16 or above 64, or q = 2 and p16 is odd
   * - 5
     - ``COLUMNS``
     - Nx is 0 or above 256, or x_first16 + (Nx - 1) p16 / q is above 127 p16
   * - 6
     - ``ROWS``
     - Nz is 0 or above 4,096, or n_first + Nz - 1 is above 8,191
   * - 7
     - ``APERTURE``
     - F16 is below 8 or above 64, or a_min is 0 or above 64
   * - 8
     - ``OUT_STRIDE``
     - ``OUT_STRIDE`` is below 2 Nz when Nx is above 1
   * - 9
     - ``ADDRESS``
     - The last byte of the channel data, ``CH_BASE`` + (A - 1) ``CH_ANGLE_STRIDE`` + 127 ``CH_LINE_STRIDE`` + 2 Ns - 1, or of the output, ``OUT_BASE`` + (Nx - 1) ``OUT_STRIDE`` + 2 Nz - 1, is above 2^40 - 1
   * - 10
     - ``ROW_A``
     - Some angle's ``ROW_A`` is negative or above 32 x 2^16
   * - 11
     - ``COL_A``
     - Some angle's ``|COL_A|`` is above 64 x 2^16 p16 / (16 q), that is (p16 x 2^18) / q
   * - 12
     - ``ROW_FIT``
     - Some band of the planner cannot take a single row (the specification's band planner)

The bounds on ``ROW_A`` and ``COL_A`` keep every tap's position rising by 0 or 1 sample a row and the two lanes of a channel within 2 p samples of each other.

Completion and errors
---------------------

A legal job completes when the write response of its last output burst has been received. Its record (tag, code 0, saturation count, cycles) enters the completion FIFO, ``DONE_COUNT`` increments and the done cause is set. When the queue is empty after a completion, the idle cause is set too.

Any read or write response other than OKAY aborts the job, on the descriptor read as well. From that cycle the master issues no new read or write burst. A request or write beat whose valid is already asserted stays unchanged until it is accepted and counts as issued before the error. A write beat is presented only for a burst whose address has been presented, so every beat has its address. Every write beat still owed for a burst whose address was issued before the error, and that was not yet presented, is sent with ``wstrb`` zero, so no byte of memory changes after the error. Every outstanding read beat and write response is accepted. When nothing is outstanding, the datapath is flushed, the record takes code 15 with the response and direction of the first error, a saturation count of zero and the tag (zero when the error came on the descriptor read), ``ERR_ADDR`` takes the address of the burst that carried it, ``DONE_COUNT`` increments, the done and abort causes are set and the queue halts. Output written before the error stays in memory.

When a read error and a write error arrive in the same cycle, the read error is the one reported. Later errors of the same job are accepted and not reported.

While halted, the queued jobs stay and no job starts. Submits are still checked and queued. Writing ``RESUME`` clears the halt. Writing ``FLUSH`` discards every queued job that is not running, and discarded jobs produce no record. ``RESUME`` and ``FLUSH`` written together flush first. Writing either while not halted is harmless, and ``FLUSH`` then drops the jobs waiting behind the running one. A job that starts in the cycle of a ``FLUSH`` counts as running and is kept. An abort and a ``RESUME`` in the same cycle leave the queue halted. A submit and a ``FLUSH`` in the same cycle keep the submitted job. A ``POP`` and a completion in the same cycle remove the oldest record and add the new one.

A pixel that saturates is counted and the job goes on.

Interrupt
---------

``IRQ_STATUS`` bits are set by their events and cleared by writing 1. When an event and a clearing write meet in one cycle, the bit stays set. ``irq`` is a registered OR of ``IRQ_STATUS`` and ``IRQ_ENABLE``, so it follows them by one cycle.

Reset
-----

``aresetn`` is the ARESETn of both AXI interfaces and must be asserted together with the interconnect and the memory behind the master, as AXI requires, so no transaction is owed across it. Reset clears every register but ``ID`` and ``VERSION``, the queue, the completion FIFO, the halt, the counters and every valid bit in the block. The channel buffer and the band accumulator keep their contents, which no job reads before writing. While ``aresetn`` is low every ``valid`` and ``ready`` output is low and ``irq`` is low, in the first cycle of reset too. The first transfer after reset, in the cycle after ``aresetn`` rises, is served normally. There is one clock and one reset, so no part of the block is reset alone.
