Command unit
============

mld_cmd is the part of the engine that software talks to. It holds the
AXI4-Lite registers, fetches descriptors from the ring, checks each one, and
plans a valid job (GEMM, convolution, depthwise convolution or pooling) as a
sequence of loads, tiles and stores for mld_dma and mld_rcv. When the last store of a job has been acknowledged it writes the
job's status record and advances ``RING_TAIL``. The register map, descriptor,
status record and error codes are those of the interface specification. This
page describes how the unit behaves inside those rules and gives the limits
that the validator enforces.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mld_cmd``
     - structural top, window outputs, per-job counters of the status record
   * - ``mld_cmd_regs``
     - AXI4-Lite port, registers, counters, interrupt
   * - ``mld_cmd_fetch``
     - descriptor request, beat capture, CRC-32 at 32 bits per cycle
   * - ``mld_cmd_val``
     - validator sequence: tile height and tile row search, extents on a pipelined multiplier, window check
   * - ``mld_cmd_val_dec``
     - descriptor decode and the checks that need no arithmetic
   * - ``mld_cmd_div``
     - serial divider of the validator (output size, M-tiles of a window job)
   * - ``mld_cmd_job``
     - job state machine: ring order, tags, barrier, aborts, watchdog, status records
   * - ``mld_cmd_plan``
     - planner: connects the four planner modules below
   * - ``mld_cmd_plan_region``
     - planner state machine, scratchpad regions, job constants, ``cmd_vcfg`` and ``cmd_ccfg``
   * - ``mld_cmd_plan_load``
     - A, band, B and parameter loads, buffer readiness, ``cmd_a_slices`` and ``cmd_b_slices``
   * - ``mld_cmd_plan_issue``
     - tile order and tile records
   * - ``mld_cmd_plan_store``
     - staging entries, residual loads, releases, stores, the transfer port and write announcements
   * - ``mld_cmd_chk_bind.sv``
     - bound SVA checkers (not synthesized)

The job state machine has its own module and reports its state on
``cmd_job_state``, so mld_saf can run a shadow copy on the same inputs.

Job flow
--------

While ``CTRL.enable`` is set, ``RING_SIZE`` is a power of two from 2 to
32768 and ``RING_HEAD`` differs from the fetch pointer, the unit fetches the
next descriptor as four 256-bit beats. The CRC-32 is folded in one word per
cycle as the beats land, so it is ready about 31 cycles after the first beat.
The validator then takes about 40 cycles. A descriptor that fails gets its
error code at once, and a valid one waits for the planner.

At most two jobs are in the engine. Job ``i`` since reset uses tag ``i mod
2``, so the tags alternate in ring order. The planner works on one job at a
time in ring order. As soon as the last tile of a job has been issued, it
starts the loads of the next job, unless that job has the barrier flag. A
barrier job is planned only after every older job has written its status
record, which is after all of their stores were acknowledged.

A job is complete when every tile has been released and every store of it
has been acknowledged. Status records are written, and ``RING_TAIL``
advances, strictly in ring order, so a job that failed validation waits for
the job ahead of it. The status record is written with all 32 strobes set.

Interrupt bits are set when a job retires:

* ``IRQ_STATUS[0]`` for a job without error whose descriptor has the
  interrupt flag.
* ``IRQ_STATUS[1]`` for every job that ends with an error code.
* ``IRQ_STATUS[2]`` when ``rcv_fatal`` or ``saf_fatal`` rises.
* ``IRQ_STATUS[3]`` for each rising edge of ``saf_nonfatal``.

``ERR_CODE``, ``ERR_ADDR`` and ``ERR_INDEX`` are updated when a failed job
retires. If the status write of an otherwise good job gets an error
response, the registers take that code and the status address, and
``IRQ_STATUS[1]`` is set instead of bit 0.

Limits
------

A job must fit its own half of the scratchpad with the smallest tile
height. The validator reports LIMIT when one of these rules fails. Here
``esize`` is the larger element size of A and B (1 byte for INT8 and FP8, 2
for BF16).

.. list-table::
   :header-rows: 1

   * - Rule
     - Full build (512 KiB)
     - Reduced build (64 KiB)
   * - ``ceil(K/32) * 32 * esize``
     - at most 2592 bytes (K up to 2592 for 8-bit, 1280 for BF16)
     - at most 256 bytes (K up to 256 for 8-bit, 128 for BF16)
   * - ``N``
     - at most 4096
     - at most 512
   * - ``M``
     - 1 to 65535
     - 1 to 65535

The K and N limits follow from the region plan below with a tile height of
8, two B buffers and two staging buffers of the widest output format. A
GEMM job with the dump or residual flag must also fit with its dump records
and residual images at some tile height, or it fails with LIMIT.

Window jobs (doc/conv.rst) reuse these limits. A convolution's
``K = KH * KW * ceil(C/32) * 32`` must meet the K rule, and ``CO`` the N
rule. The other window limits and the order of the checks are those of
doc/conv.rst.

Other rules that the validator applies:

* Opcodes 0x01 to 0x05 are accepted. Words 22 to 25 must be zero for GEMM,
  and words 1 and 2 for a window job. ``CO`` must be zero unless the job is
  a convolution, and the B address must be zero for pooling. These fail
  with RESERVED.
* INT8 operands pair only with INT8 and give INT8 or raw INT32 output. FP
  operands give FP8, BF16 or raw FP32 output. Output formats 6 and 7 are
  undefined.
* The clip flag is allowed only with INT8 output, ReLU only with an output
  that is not raw, and the dump flag only with check rows on. Depthwise
  convolution and pooling tiles never pass through mld_chk, so these jobs
  must not have the dump flag (FLAGS).
* The A, B, C and status addresses, the parameter address unless the output
  is raw or the job is pooling, the dump address when the dump flag is set
  and the residual address when the residual flag is set must be 32-byte
  aligned. The window bounds need no alignment.
* Every region must lie in ``[window base, window limit)``. For GEMM the
  extents are ``ceil(K/32) * M * 32 * esize(A)`` for A,
  ``ceil(N/32) * K * 32 * esize(B)`` for B, ``ceil(N/32) * M * 32 * obytes``
  for C and for the residual tensor, ``ceil(N/32) * 384`` for the parameters
  (not checked for raw output), 32 bytes for the status record and the dump
  extent given below. Window jobs use the layouts of doc/conv.rst. Pooling
  has no B and no parameter region.
* When the fetch returns an error response, the job ends with FETCH and the
  other checks are skipped, because the descriptor was not received.

The validator computes ``OH`` and ``OW``, and the M-tile count of a
convolution with the dump flag, with a serial divider of one bit per cycle,
so a window descriptor takes longer to check than a GEMM descriptor.

Regions and tile height
-----------------------

The scratchpad is split into two halves, and tag ``t`` owns the half that
starts at ``t * SPM_KIB * 512``. Inside its half a job lays out its regions
in this order:

.. list-table::
   :header-rows: 1

   * - Region
     - Size
   * - parameters
     - ``ceil(N/32) * 384``, none for raw output
   * - B buffers (3 or 2)
     - ``ceil(K/32) * 32 * 32 * esize(B)`` each, one 32-column block of all K
   * - A buffers (2)
     - ``M_t * ceil(K/32) * 32 * esize(A)`` each, one M-tile of all K
   * - staging buffers (4 or 2)
     - ``2 * M_t * 32 * obytes``, plus 4096 with the dump flag

The tile height ``M_t`` is the first of 256, 128, 64, 32, 16 and 8 for
which the regions fit the half, trying three B and four staging buffers
before two and two at each height. You need this rule to find the dump
layout. The 256 x 256 x 256 INT8 job gets ``M_t = 256`` with three B and four
staging buffers.

With the residual flag every staging buffer is larger by
``2 * M_t * 32 * obytes``. The residual image sits right after the two
output images (``ROFS`` in ``cmd_vcfg``) and the dump record after it.

The A buffer of an M-tile stays resident across all its N-stripes. B is
loaded per 32-column block, and a stripe refers to one block, or two when it
crosses a block boundary. When every B block of a GEMM or convolution job
has its own B buffer (``ceil(N/32)`` at most 3, or 2 with two B buffers), the
blocks are loaded once and stay for the whole job. Otherwise they are loaded
again for every M-tile.

Window jobs
~~~~~~~~~~~

A window job is planned in tiles of ``R`` whole output rows, so that
``M_t = R * OW`` is at most 256. Its regions are placed in the same order as
a GEMM job's:

.. list-table::
   :header-rows: 1

   * - Region
     - Convolution
     - Depthwise convolution
     - Pooling
   * - parameters
     - ``ceil(CO/32) * 384``
     - ``ceil(C/32) * 384``
     - none
   * - B buffers (3 or 2)
     - ``K * 32 * esize(B)``, one block of all K
     - ``KH * KW * 32 * esize(B)``, one channel group
     - none
   * - A band buffers (2)
     - ``ceil(C/32) * rows * W * 32 * esize(A)``
     - ``rows * W * 32 * esize(A)``
     - ``rows * W * 32 * esize(A)``
   * - staging buffers (4 or 2)
     - as GEMM with ``M_t = R * OW``
     - as GEMM
     - as GEMM

Here ``rows = min(H, (R-1)*SH + (KH-1)*DH + 1)`` is the band height of a
tile. The validator picks the largest ``R`` up to ``min(OH, 256/OW)`` for
which the regions fit the half with two B and two staging buffers, and then
uses three and four if those also fit at that ``R``. The search sets one bit
of ``R`` at a time from bit 8 down, which finds the largest ``R`` because
the footprint grows with ``R``. A job for which even ``R = 1`` does not fit
fails with FOOTPRINT.

Three depthwise B buffers with an odd ``KH * KW`` and 8-bit weights end 32
bytes off a 64-byte boundary. The planner then leaves 32 bytes free after
them, because the staging buffers must start 64-byte aligned, and the
validator counts these bytes when it checks whether three B and four staging
buffers fit.

A convolution runs as a GEMM with ``M = OH * OW``, ``N = CO`` and the ``K``
above, and its B blocks are loaded exactly as a GEMM's. Depthwise and pooling
jobs are planned as window tiles. For each M-tile, and for each channel
group in it, the band of that group is loaded, then (depthwise only) the
group's ``KH * KW`` weight rows, and then one tile per stripe of up to
``DCOLS`` channels (``DCOLS-1`` with two committed columns) inside the
group. A stripe never crosses a channel group.

Loads, tiles and stores
-----------------------

Every transfer carries the job tag, and its ID identifies the buffer:

.. list-table::
   :header-rows: 1

   * - ID bits 5:4
     - Kind
     - Bits 3:0
   * - 0
     - A load
     - buffer in bit 2, sequence in bits 1:0
   * - 1
     - B load
     - buffer in bits 3:2, sequence in bits 1:0
   * - 2
     - parameter or residual load
     - 0 for the parameter block; for residual rows the staging buffer in bits 3:2 and the image plus one in bits 1:0
   * - 3
     - store
     - staging buffer in bits 3:2, part in bits 1:0 (0 first image, 1 second image, 2 dump, 3 with bits 3:2 set marks a status write)

The first three operand loads of a job are B block 0 slice 0, A k-block 0
of M-tile 0 and the parameter block. Residual loads run beside them. A job
with raw output reads no parameters. After that A and B loads alternate. An A load covers one 32-element k-block of the
M-tile's rows, and a B load covers one K-slice of ``ROWS`` rows of a block.
At most four loads per buffer are outstanding. Completions may arrive in any
order, and the readiness counts advance only in issue order.

A window job loads its A operand as bands. A band transfer holds the input
rows ``max(0, IY0)`` to ``min(H-1, IY0 + rows - 1)`` of one channel group,
as runs of one input row (``W * 32 * esize(A)`` bytes) with ``CNT0`` rows.
A row of 64 KiB or more is sent as ``CNT1`` rows of ``W`` one-pixel runs.
Group ``g`` of a convolution band lands at ``ABASE + g * ASTR``, where
``ASTR = rows * W * 32 * esize(A)``. Pooling loads no B block and no
parameters, so its first load is the first band.

With the residual flag the planner loads each tile's residual rows into the
tile's staging buffer at ``SBASE + ROFS`` before it issues the tile. A load
is one run of ``MROWS * 32 * obytes`` bytes from
``R + ((N0 div 32) * M + M0) * 32 * obytes``, and a tile that spans two
blocks has a second load for its second image. The residual load of the next
tile starts as soon as its staging buffer is free.

``cmd_a_slices`` and ``cmd_b_slices`` count K-slices of ``ROWS`` rows. In
the reduced build an A load adds four slices (fewer at the end of K). When a
B buffer's block is followed by another block of the same stripe, the buffer
reports the smaller of the two counts, so that a stripe that spans two blocks
starts only on rows present in both. After an abort, both counts of the tag
read 255 so that the tag's issued tiles drain.

A tile is issued when its A buffer and its B blocks have at least one slice,
the parameter block has arrived and its staging buffer is free. Staging
buffer ``ID mod NS`` is used, where ``NS`` is 4 or 2. The record's ``ASTR``
is the distance between 32-element k-blocks in the A buffer (``M_t * 32 *
esize``), ``BBASE2`` is the buffer of the next block and ``BOFF`` equals
``N0 mod 32``. With two committed columns in ``rcv_fmap`` at the start of
planning, stripes are ``DCOLS-1`` columns wide for the whole job.

A column committed while a job runs does not change the job's stripes. When
the second column is committed, mld_rcv issues each later tile of ``DCOLS``
columns narrowed and follows it with a tail run (doc/rcv.rst). Every column
is then written once, and the job's tiles released (status word 4) are the
tiles planned at its start, whatever the timing of the commit. The job's
later full-width tiles take two array runs each, and the next job is planned
with narrowed stripes.

For window jobs ``cmd_a_slices`` counts the channel groups of the band that
have arrived, and a depthwise job's B buffer reads 1 once its weight rows
are in. The record fields of a window tile are:

.. list-table::
   :header-rows: 1

   * - Field
     - Convolution
     - Depthwise convolution and pooling
   * - ``OPK``
     - ``MLD_OPK_CONV``
     - ``MLD_OPK_DW`` or ``MLD_OPK_POOL``
   * - ``MROWS``, ``M0``
     - ``R_t * OW`` and ``oy0 * OW``, with ``R_t`` the tile's output rows
     - same
   * - ``IY0``, ``IYLO``
     - ``oy0*SH - PT`` and ``max(0, IY0)``
     - same
   * - ``ABASE``, ``ASTR``
     - band buffer and the distance between its channel groups
     - band buffer of the tile's group, ``ASTR`` as for convolution
   * - ``KLEN``
     - ``K``
     - ``KH * KW``
   * - ``N0``, ``NCOLS``
     - as GEMM over ``CO``
     - channels of the stripe inside one group
   * - ``BBASE``
     - B block as GEMM
     - weight rows of the group (depthwise), unused for pooling

``cmd_ccfg`` carries the window geometry of each tag from the start of
planning until the tag's next job. ``cmd_tile`` and ``cmd_xf`` read zero from
reset until the first tile and the first transfer.

On release the tile's store is queued. Each image is one transfer of
``MROWS`` runs of ``32 * obytes`` bytes, with a strobe pattern that selects
the tile's columns of that block. A tile that spans two blocks has two
transfers. The store beat count announced to mld_saf is ``MROWS * obytes``
per image. Announcements are made when mld_dma takes the transfer, in that
order. Status writes are announced as one beat with ID 0x3F. At most seven
stores are open. A status write waits until no store is open, because
mld_dma sends it ahead of queued stores, and no store is started while a
status write is claimed or waits to be taken. Stores that an abort drops are
no longer counted once ``dma_abort_done`` arrives.

Checksum dump
-------------

With the dump flag, every tile leaves a record of 4096 bytes in memory. The
record of tile ``t`` (tiles numbered from 0 in planner order, M-tile by
M-tile and stripe by stripe within it) starts at ``dump address + 4096 *
t``. It holds 32-bit words at these word offsets:

.. list-table::
   :header-rows: 1

   * - Word
     - Contents
   * - ``i`` (0 to ``MROWS-1``)
     - checksum column at data row ``i``
   * - ``256 + i``
     - magnitude column at data row ``i``
   * - ``512 + l``
     - recombined checksum row at logical column ``l`` (``l = DCOLS`` is the checksum column, the corner; the magnitude column has no word here)
   * - ``576 + l``
     - magnitude row at logical column ``l`` (FP only)

Every other word of the record is zero. mld_vpu builds the record in the
tile's staging buffer after the two image areas, so the record of a tile is
at ``SBASE + DBASE``, where ``DBASE`` in ``cmd_vcfg`` is the offset
``2 * M_t * 32 * obytes``. The planner stores the record as one transfer of
64 runs of 64 bytes after the tile's images.

The validator sizes the dump region for narrowed stripes, ``ceil(M/M_t) *
ceil(N/(DCOLS-1)) * 4096`` bytes, so a job never fails WINDOW because of a
column repair.

Errors and aborts
-----------------

A job error ends only its own job. The first error of a running job is kept,
with these sources and addresses:

.. list-table::
   :header-rows: 1

   * - Source
     - Code
     - Error address
   * - ``dma_xf_done_err`` of the job's tag
     - the reported code (0x10 to 0x14)
     - ``dma_xf_done_addr``
   * - ``rcv_job_err_valid``
     - ``rcv_job_err_code`` (POISON)
     - ``rcv_job_err_addr``
   * - ``saf_st_mismatch_valid``
     - STCOUNT
     - 0
   * - watchdog
     - WATCHDOG
     - 0

The watchdog counts cycles from the start of planning. Its budget is
descriptor word 3, or ``WDOG_DEFAULT`` when that word is zero.

On an error the planner stops the job's loads, tiles and stores and frees
its staging entries. One ``cmd_abort_valid`` pulse with ``cmd_abort_tag``
goes to mld_dma and mld_rcv once the planner holds no transfer or tile of
that tag, and only one abort is outstanding at a time. After
``dma_abort_done`` the tag is held for
``(floor(K/ROWS) + 5) * 2^max(log2(M_t) + 3, 9) + 4096`` cycles, because tiles
already issued still drain through the datapath and write into the tag's
staging buffers. The job then retires with its code.

When ``rcv_fatal`` or ``saf_fatal`` rises, no further descriptor is fetched
and nothing more is issued or stored. Every job in the engine that has no
error of its own ends with FATAL, after its abort, and ``STATUS.fatal``
stays set until reset.

A status record is not written for CRC and FETCH errors, or when the status
address is not aligned or lies outside the window, because the address
cannot be trusted. ``RING_TAIL`` still advances past the job.

Register details
----------------

A write to a read-only register is ignored and answered with OKAY.
``DOORBELL`` reads as zero. A fault map write sends ``cmd_fmap_we`` with the
other half of the map taken from ``rcv_fmap``, and it is ignored while a job
is in the engine. ``RING_HEAD`` and ``RING_TAIL`` are indices below
``RING_SIZE``. Ring base, size and head must not change while jobs are in
the engine. ``BUILD2[15:8]`` reads 4, the AXI4 ID width.

Job counters
------------

mld_cmd keeps the counts of words 3, 5 and 7 of the status record for each
tag, and mld_cmd_job keeps the tiles released and data exceptions. Each
event is counted for the tag it carries, and only while the job of that tag
is running, aborting or draining.

.. list-table::
   :header-rows: 1

   * - Event
     - Tag
   * - ``rcv_cnt_retry``
     - ``rcv_cnt_retry_tag``
   * - ``rcv_cnt_transient``
     - ``rcv_cnt_transient_tag``
   * - ``rcv_cnt_repair``
     - ``rcv_cnt_repair_tag``
   * - ``spm_ecc_corr_job[3:0]``, ``spm_ecc_corr_job[7:4]``
     - 0 and 1 (scratchpad half)
   * - ``acc_ecc_corr``
     - ``acc_ecc_corr_tag``
   * - ``rcv_fatal_lane`` (a new lane other than 0xFF)
     - ``rcv_fatal_lane_tag``

The counts of a tag are cleared when its job starts and when it retires, so a
job that the validator rejects reports zero. They are taken into the record in
the cycle the job sequencer claims the status write. The transient and column
counts saturate at 255, and the retry and correction counts wrap at 2^32.
``FAIL_LANE`` keeps the last lane other than 0xFF seen on ``rcv_fatal_lane``
until reset. The ``CNT_*`` registers count every event, whatever its tag.

The ports ``rcv_cnt_retry`` and ``ecc_count`` of mld_cmd_job are no longer
read. They stay on the module, because the mld_saf shadow of the job
sequencer is wired to them.

Verification
------------

The unit testbench (``dv/cmd``) drives the register port and models mld_dma
and mld_rcv. A script builds a ring of 100 descriptors and the expected
result of each from its own validator and zlib, and for every job that is
planned it writes the expected tiles, bands, residual loads and window
geometry in planner order. The script's tile-row search tries every ``R``
rather than one bit at a time. The fake DMA completes transfers after a
random latency and out of order, and the fake recovery unit releases a tile
only when both its counts are full, in shuffled order, and drops an aborted
job's tiles. The testbench checks every status record and its order, that
every valid byte of C is written exactly once, each tile record against the
plan, that each tile points at the A rows, bands and B blocks its buffers
received both at issue and at release, that residual rows arrive before their
tile, store after release, barriers, the first load order, the announced beat
counts, the counters, the zero tile record before the first tile and the
fatal stop. The counter pulses carry random tags, and every record must hold
the retries, transients, committed columns and corrections of its own tag
while its job was active. The fatal stop drives a random lane on
``rcv_fatal_lane``, which must appear in ``FAIL_LANE`` and in exactly one
record. The bound checkers run in both unit tests.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Result
   * - ``cmd_unit``
     - full
     - passes, 100 jobs: GEMM, convolution, depthwise convolution and both poolings, residual adds, jobs at the limits, every error code except 0x11, 0x13 and 0x14, which take the path of 0x10 and 0x12
   * - ``cmd_unit_small``
     - reduced
     - passes, the same ring built for the reduced limits
   * - ``cmd_regs_header``
     - none
     - passes, header and RTL offsets, opcodes, descriptor words and error codes match the specification
