Interface
=========

Malindang-NPU is a self-checking matrix engine. Software places job
descriptors in a ring in memory and writes the doorbell register. The engine
fetches each descriptor, checks it, loads the operands over its AXI4 manager
port, computes and checks every output tile, and writes the results and a
status record back to memory. This page gives everything that can be seen at
the ports of ``mld_top``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 400 MHz clock for the whole engine, both AXI ports included
   * - ``rst_n``
     - in
     - 1
     - active-low reset, asserted asynchronously, released through a synchronizer
   * - ``s_axil_*``
     - sub
     - 32 data, 12 address
     - AXI4-Lite register port (``awvalid awready awaddr awprot wvalid wready wdata wstrb bvalid bready bresp arvalid arready araddr arprot rvalid rready rdata rresp``)
   * - ``m_axi_*``
     - mgr
     - 256 data, 40 address, 4 ID
     - AXI4 memory port (``aw* w* b* ar* r*`` with ``id addr len size burst cache prot``, ``wstrb``, ``wlast``, ``resp``, ``rlast``)
   * - ``irq``
     - out
     - 1
     - level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` not zero
   * - ``alarm_fatal``, ``alarm_fatal_n``
     - out
     - 1 each
     - fatal alarm pair; alarm when ``alarm_fatal`` is 1 and ``alarm_fatal_n`` is 0
   * - ``alarm_nonfatal``, ``alarm_nonfatal_n``
     - out
     - 1 each
     - non-fatal alarm pair, same encoding
   * - ``alarm_cause``
     - out
     - 8
     - cause of the first alarm since reset (see Safety)

The memory port issues INCR bursts only, with ``size`` 5 (32 bytes), ``len``
up to 15, and never crosses a 4 KiB boundary. ``cache`` is 4'b0011 and
``prot`` is 3'b000. Reads use IDs 0 to 15 and may complete in any order,
with beats of different IDs interleaved. Writes use IDs 0 to 7.

The memory must complete every burst within 4,000 cycles. A job that ends by
an error or its watchdog waits for its open bursts, and one that has not
drained 4,096 cycles after its abort raises the fatal alarm (0x03).

Reset
-----

While ``rst_n`` is low, and until the second rising edge of ``clk`` after it
rises, no port accepts a transfer: ``awready``, ``wready`` and ``arready``
of the register port are low, and every ``valid`` of the memory port is low.
A reset loses every job in progress, the ring pointers, the fault map and the
counters, and sets every register to its reset value. Because a tile is
stored only after its verdict, a reset in mid-job can leave a job partly
written but never writes an unchecked tile. The memory subordinate must be
reset together with the engine, as the AXI protocol requires.

Registers
---------

Registers are 32 bits wide at 32-bit aligned offsets. ``wstrb`` must be all
ones; a write with another strobe is ignored and answered with SLVERR. A read
of an unmapped offset returns zero with SLVERR, and a write to one is ignored
with SLVERR. A read and a write that arrive in the same cycle are served
write first, so the read returns the new value.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x4D4C4430
     - identification
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - ``[31:24]`` major, ``[23:16]`` minor and ``[15:0]`` patch number (0.1.0)
   * - 0x008
     - ``BUILD``
     - RO
     - build
     - ``[7:0]`` rows, ``[15:8]`` data columns, ``[31:16]`` scratchpad KiB
   * - 0x00C
     - ``BUILD2``
     - RO
     - build
     - ``[7:0]`` address width, ``[15:8]`` ID width
   * - 0x010
     - ``CTRL``
     - RW
     - 0
     - ``[0]`` enable: descriptors are fetched only while set
   * - 0x014
     - ``STATUS``
     - RO
     - 0
     - ``[0]`` busy, ``[1]`` fatal, ``[3:2]`` jobs in the engine
   * - 0x020
     - ``RING_BASE_LO``
     - RW
     - 0
     - ring base address bits 31:0, 128-byte aligned (bits 6:0 read as zero)
   * - 0x024
     - ``RING_BASE_HI``
     - RW
     - 0
     - ring base address bits 39:32
   * - 0x028
     - ``RING_SIZE``
     - RW
     - 0
     - ring entries, a power of two from 2 to 32768; other values stop fetching
   * - 0x02C
     - ``RING_HEAD``
     - RO
     - 0
     - index of the first slot software has not yet handed over
   * - 0x030
     - ``RING_TAIL``
     - RO
     - 0
     - index of the next slot whose status the engine will write
   * - 0x034
     - ``DOORBELL``
     - WO
     - 
     - writes ``RING_HEAD`` with ``wdata[15:0]``
   * - 0x040
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - ``[0]`` job done, ``[1]`` job error, ``[2]`` fatal, ``[3]`` non-fatal alarm. A bit set in the cycle of its W1C write stays set.
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - 0
     - enables of the same bits
   * - 0x050
     - ``ERR_CODE``
     - RO
     - 0
     - code of the last failed job
   * - 0x054
     - ``ERR_ADDR_LO``
     - RO
     - 0
     - address of the last error, bits 31:0
   * - 0x058
     - ``ERR_ADDR_HI``
     - RO
     - 0
     - bits 39:32
   * - 0x05C
     - ``ERR_INDEX``
     - RO
     - 0
     - ring index of the last failed job
   * - 0x060
     - ``FAULT_MAP_LO``
     - RW
     - 0
     - committed faulty physical columns 31:0; writes take effect only while no job is in the engine
   * - 0x064
     - ``FAULT_MAP_HI``
     - RW
     - 0
     - physical columns 34:32 in ``[2:0]``
   * - 0x070
     - ``KAPPA``
     - RO
     - 0
     - kappa of the last checked FP tile
   * - 0x074
     - ``NTERM``
     - RO
     - 0
     - n of the last checked FP tile
   * - 0x080
     - ``CNT_TILES``
     - RW
     - 0
     - tiles released; a write clears
   * - 0x084
     - ``CNT_RETRIES``
     - RW
     - 0
     - tile retries
   * - 0x088
     - ``CNT_TRANSIENT``
     - RW
     - 0
     - faults, located or not, that did not repeat when their tile ran again
   * - 0x08C
     - ``CNT_REPAIRS``
     - RW
     - 0
     - columns committed to the fault map
   * - 0x090
     - ``CNT_DATAEXC``
     - RW
     - 0
     - data-exception verdicts
   * - 0x094
     - ``CNT_ECC``
     - RW
     - 0
     - corrected single-bit errors in the scratchpad and accumulator
   * - 0x098
     - ``FAIL_LANE``
     - RO
     - 0
     - ``[5:0]`` post-processor lane of the last failed window tile, ``[31]`` valid
   * - 0x09C
     - ``SCRUB_ADDR``
     - RO
     - 0
     - ``[19:0]`` scratchpad byte address of the lowest uncorrectable lane of the last word in which the scrubber found a double-bit error, ``[31]`` valid
   * - 0x0A0
     - ``WDOG_DEFAULT``
     - RW
     - 0x00100000
     - job watchdog budget in cycles when the descriptor gives none
   * - 0x0B0
     - ``SAF_CAUSE``
     - RO
     - 0
     - first cause in bits 7:0 (same as ``alarm_cause``), mask of events 0 to 23 in bits 31:8
   * - 0x0B4
     - ``SAF_CAUSE_HI``
     - RO
     - 0
     - mask of events 24 to 55 in bits 31:0 (events 54 and 55 are not assigned and read as 0)

The C header ``sw/mld_regs.h`` gives the same offsets and fields.

Descriptor ring
---------------

The ring holds ``RING_SIZE`` descriptors of 128 bytes at ``RING_BASE``.
Software writes descriptors at ``RING_HEAD`` and then writes the new head to
``DOORBELL``. The ring is empty when head equals tail, so software keeps one
slot free. The engine fetches slots in order while ``CTRL.enable`` is set,
writes each job's status record, advances ``RING_TAIL`` strictly in ring
order, and sets ``IRQ_STATUS`` bits.

Descriptor
----------

A descriptor is 32 little-endian words. Word 31 holds the CRC-32 (the zlib
polynomial, reflected, initial value and final XOR 0xFFFFFFFF) of bytes 0 to
123. Reserved bits must be zero.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 7:0
     - opcode: 0x01 GEMM, 0x02 convolution, 0x03 depthwise convolution, 0x04 max pooling, 0x05 average pooling
   * - 0
     - 9:8, 11:10
     - format of A and of B: 0 INT8, 1 FP8 E4M3, 2 FP8 E5M2, 3 BF16
   * - 0
     - 14:12
     - output format: 0 INT8, 1 FP8 E4M3, 2 FP8 E5M2, 3 BF16, 4 raw INT32, 5 raw FP32
   * - 0
     - 16
     - interrupt on completion
   * - 0
     - 17
     - barrier: wait for every write of earlier jobs to be acknowledged
   * - 0
     - 18
     - check rows off
   * - 0
     - 19
     - checksum dump
   * - 0
     - 20
     - ReLU
   * - 0
     - 21
     - clip to ``[CLIP_LO, CLIP_HI]`` (INT8 output)
   * - 0
     - 22
     - residual add from the residual address (GEMM, convolution and depthwise convolution)
   * - 1
     - 15:0, 31:16
     - M, N (GEMM only, zero otherwise)
   * - 2
     - 15:0
     - K (GEMM only, zero otherwise)
   * - 3
     - 31:0
     - watchdog budget in cycles, 0 for ``WDOG_DEFAULT``
   * - 4, 5
     - 
     - A address (word 5 bits 7:0 are bits 39:32)
   * - 6, 7
     - 
     - B address
   * - 8, 9
     - 
     - C address
   * - 10, 11
     - 
     - parameter address
   * - 12, 13
     - 
     - status record address
   * - 14, 15
     - 
     - checksum dump address
   * - 16, 17
     - 
     - window base
   * - 18, 19
     - 
     - window limit (first byte past the window)
   * - 20
     - 7:0, 15:8, 23:16
     - zero point, ``CLIP_LO``, ``CLIP_HI`` (signed bytes)
   * - 21
     - 31:0
     - job cookie, copied into the status record
   * - 22
     - 15:0, 31:16
     - input height ``H``, input width ``W`` (window operations)
   * - 23
     - 15:0, 31:16
     - input channels ``C``, output channels ``CO`` (``CO`` for convolution only)
   * - 24
     - 3:0, 7:4, 11:8, 15:12, 19:16, 23:20
     - kernel ``KH``, ``KW``, stride ``SH``, ``SW``, dilation ``DH``, ``DW``
   * - 25
     - 7:0, 15:8, 23:16, 31:24
     - padding top, bottom, left, right
   * - 26, 27
     - 
     - residual address, used with the residual flag
   * - 28 to 30
     - 
     - reserved
   * - 31
     - 31:0
     - CRC-32

Tensors use the native layouts, with elements of 1 byte (INT8, FP8) or 2
bytes (BF16). A is ``[ceil(K/32)][M][32]``, B is ``[ceil(N/32)][K][32]`` and
C is ``[ceil(N/32)][M][32]`` in the output format (4 bytes for raw). The
window operations, their layouts and their rules are given in doc/conv.rst.
The residual tensor has the layout and format of C. Padding
elements in memory are never read into a result. The parameter block holds,
for each group of 32 output channels, three vectors of 32 words: bias
(INT32, or FP32 for FP), multiplier (INT32) or scale (FP32), and shift
(``[5:0]``, INT only). Groups are 384 bytes apart.

Status record
-------------

The engine writes 32 bytes at the status address when a job ends.

.. list-table::
   :header-rows: 1

   * - Word
     - Contents
   * - 0
     - ``[7:0]`` error code, ``[8]`` done (always 1), ``[31:16]`` ring index
   * - 1
     - job cookie
   * - 2
     - error address bits 31:0
   * - 3
     - ``[7:0]`` error address bits 39:32, ``[15:8]`` transients, ``[23:16]``
       columns committed, ``[29:24]`` failing window lane, ``[30]`` reserved
       (0), ``[31]`` failing lane valid
   * - 4
     - tiles released
   * - 5
     - tile retries
   * - 6
     - data-exception verdicts
   * - 7
     - corrected ECC errors

Words 3 to 7 count the events of this job only, even while the next job
runs beside it. Each event carries the tag of the job whose tile or buffer it
concerns: retries, transients and committed columns the tag of the tile that
mld_rcv decided on, scratchpad corrections the half of the scratchpad that
was read (the lower half belongs to tag 0, the upper half to tag 1), and
accumulator corrections the tag of the row's tile. An event counts while its
job is running, aborting or draining. The transient and column counts
saturate at 255. The failing lane is set when a window tile fails its lane
check twice and stops the engine, and it is written into the record of the
job whose tile failed. The counter
registers (``CNT_*``) count the events of every job.

Error codes
-----------

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Raised when
   * - 0x00
     - none
     - the job completed
   * - 0x01
     - CRC
     - the descriptor CRC-32 does not match
   * - 0x02
     - OPCODE
     - the opcode is not supported
   * - 0x03
     - FORMAT
     - a format or output format is not defined, or INT8 is paired with an FP format
   * - 0x04
     - FLAGS
     - a flag is set that the opcode or format does not allow
   * - 0x05
     - ZERO
     - M, N or K is zero, or ``H``, ``W``, ``C`` or a convolution's ``CO`` is zero
   * - 0x06
     - LIMIT
     - a size exceeds the limits of the planner (cmd.rst, Limits)
   * - 0x07
     - ALIGN
     - an address is not 32-byte aligned, or the status address is not 32-byte aligned
   * - 0x08
     - WINDOW
     - a region the job touches lies partly outside its window
   * - 0x09
     - RESERVED
     - a reserved bit or word is not zero
   * - 0x0A
     - FETCH
     - the descriptor fetch got SLVERR or DECERR
   * - 0x0B
     - KERNEL
     - a kernel size is zero or above the operation's limit
   * - 0x0C
     - STRIDE
     - a stride is zero or above 7
   * - 0x0D
     - DILATION
     - a dilation is zero or above 7
   * - 0x0E
     - PADDING
     - a padding is above 7, or the padded input is smaller than the dilated kernel
   * - 0x0F
     - FOOTPRINT
     - a window job does not fit its half of the scratchpad even with tiles of one output row
   * - 0x10, 0x11
     - RD_SLVERR, RD_DECERR
     - a read of the job got SLVERR or DECERR
   * - 0x12, 0x13
     - WR_SLVERR, WR_DECERR
     - a write of the job got SLVERR or DECERR
   * - 0x14
     - XF_WINDOW
     - a transfer touched an address outside the window (not reachable from a valid descriptor)
   * - 0x20
     - POISON
     - an operand, parameter or staging read found an uncorrectable word
   * - 0x21
     - STCOUNT
     - a store's beat count did not match
   * - 0x30
     - WATCHDOG
     - the job ran past its cycle budget
   * - 0x40
     - FATAL
     - the engine raised a fatal error while the job ran

When several checks fail, the code of the earliest check is reported. The
checks run in the order CRC, OPCODE, FORMAT, FLAGS, ZERO, KERNEL, STRIDE,
DILATION, PADDING, LIMIT, FOOTPRINT, ALIGN, WINDOW and RESERVED, so for a
GEMM descriptor this is the lowest code. The error address is the descriptor
address for codes 0x01 to 0x0F, the address of the failing
beat's burst for codes 0x10 to 0x14, and the scratchpad byte address for
0x20.

Safety
------

The engine drives two alarms to the SoC safety controller, each as a pair
of separate flops. The fatal alarm is raised when ``alarm_fatal`` is 1 and
``alarm_fatal_n`` is 0, and the non-fatal alarm likewise. A pair in any
other state than ``(0, 1)`` or ``(1, 0)`` is itself a fault. Both alarms
hold until reset. After a fatal alarm no further descriptor is fetched and
nothing more is issued or stored, and ``STATUS.fatal`` is set.

``alarm_cause`` and ``SAF_CAUSE[7:0]`` hold the code of the first event
since reset. When events arrive in the same cycle, the one with the lowest
event index wins, so a fatal event wins over a non-fatal one.
Every event also has a sticky mask bit, which is set once the event has
occurred, whether it came first or later. Event ``i`` is ``SAF_CAUSE[8+i]``
for ``i`` up to 23 and ``SAF_CAUSE_HI[i-24]`` above. Reset clears both
registers.

.. list-table::
   :header-rows: 1

   * - Code
     - Event index
     - Alarm
     - Cause
   * - 0x00
     - none
     - none
     - no event since reset
   * - 0x01
     - 0
     - fatal
     - recovery fatal error (``rcv_fatal``)
   * - 0x02
     - 1
     - fatal
     - array row valid differs from its duplicate
   * - 0x03
     - 2
     - fatal
     - an abort did not drain within 4,096 cycles
   * - 0x20 to 0x2A
     - 3 to 13
     - fatal
     - shadow mismatch of the job sequencer, feed pass sequencer, recovery machine, DMA read command, read burst, write command, write burst and write response machines, planner tile issue, checker slot sequencing and post-processor tile end, in this order
   * - 0x30 to 0x44
     - 14 to 34
     - fatal
     - duplicated valid mismatch of ``feed_row_valid``, ``rcv_iss_valid``, ``rcv_rel_valid``, ``acc_fin_valid``, ``acc_out_valid``, ``chk_vrd_valid``, ``vpu_tend_valid``, ``dma_xf_done_valid``, ``dma_st_beats_valid``, ``cmd_abort_valid``, ``dma_abort_done``, ``cmd_tile_valid``, ``feed_win_valid``, ``feed_wld_valid``, ``cse_wsum_valid``, ``feed_poison_valid``, ``cmd_sts_req_valid``, ``cmd_dsc_req_valid``, ``vpu_wr_req_valid``, ``dma_sts_done_valid`` and ``dma_dsc_rsp_valid``, in this order
   * - 0x45 to 0x4E
     - 35 to 44
     - fatal
     - duplicated valid mismatch of ``dma_spm_req_valid``, ``feed_act_req_valid``, ``feed_wgt_req_valid``, ``vpu_rd_req_valid``, ``feed_cse_win_valid``, ``cmd_xf_valid``, ``cmd_st_exp_valid``, the mld_dma error report, ``spm_job_err_valid`` and ``rcv_job_err_valid``, in this order (0x4F and 0x50, events 45 and 46, are not assigned)
   * - 0x04 to 0x07
     - 47 to 50
     - fatal
     - an abort did not drain mld_feed, mld_vpu, mld_rcv or the planner, in this order
   * - 0x10
     - 51
     - non-fatal
     - a store's beat count did not match (the job ends with STCOUNT)
   * - 0x11
     - 52
     - non-fatal
     - a write beat or burst that belongs to no announced store, or an overflow of the store or burst queue
   * - 0x12
     - 53
     - non-fatal
     - the scrubber found a double-bit error in a scratchpad word that no job owns

Scratchpad collisions
---------------------

Requests from different clients to the same scratchpad address always meet
in one bank, so they are never accepted in the same cycle. The bank serves
them in its arbitration order (a forced scrub, then clients that have waited
four or more cycles, then the feed, the DMA, the post-processor write, the
post-processor read and an idle scrub), and the request served later sees
the result of the earlier one. The planner never gives one buffer to two
clients at once, so this order matters only for a faulty job.

Memory port collisions
----------------------

Reads and writes of different jobs use the same memory port. Their order is
free, except that a job with the barrier flag issues no load before every
write of earlier jobs has been acknowledged, and status records are written
in ring order. Write data can reach the port before the address of its
burst, which AXI4 allows, so the memory must accept it.
