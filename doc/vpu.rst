Post-processor
==============

mld_vpu takes the finished data rows of each tile from mld_acc, applies the
epilogue in ``DCOLS`` lanes and writes the results into the tile's staging
image in the scratchpad. It also runs pooling and depthwise convolution
(window tiles, doc/conv.rst) on windows that mld_feed streams to it, one
channel per lane. A rotating check lane repeats one lane's work on every
row. The unit also adds residual tensors, writes the checksum dump and sends
mld_rcv a tile-end record for every run.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - mld_vpu
     - shell with the instances below and their wiring
   * - mld_vpu_issue
     - issue decode of the tile record, ``cmd_vcfg`` and ``cmd_ccfg`` (formats, bases, taps and identity thresholds)
   * - mld_vpu_rd
     - read port sharing and the routing of each response to its client
   * - mld_vpu_start
     - row start, the choice between a buffer row and a window pixel, and the pooling weight
   * - mld_vpu_result
     - result queue of ``MLD_VPU_WFIFO_DEPTH = 16`` rows, its room count and ``vpu_row_valid``
   * - mld_vpu_tab
     - tile table, failed checks and progress of each tile, tile-end records
   * - mld_vpu_lanes
     - the ``DCOLS + 1`` lanes with their window MACs and the ``DCOLS`` window checks
   * - mld_vpu_rchk
     - row identity beside the lanes, check lane compare and window MAC compare
   * - mld_vpu_ibuf
     - input buffer of ``MLD_VPU_CREDITS = 2*L*ROWS + 64`` rows
   * - mld_vpu_param
     - parameter fetch into per-slot registers
   * - mld_vpu_wgt
     - depthwise weight fetch, per-slot weight store and tap sums
   * - mld_vpu_res
     - residual row fetch and the residual queue
   * - mld_vpu_win
     - window stream handshake, pixel order and the pixel pipeline beside the MACs
   * - mld_vpu_wmac
     - window MAC of one lane (multiply-add chain, maximum, average), ``DCOLS + 1`` instances
   * - mld_vpu_wchk
     - partial sums of one lane for the depthwise identity, its row snapshot and check results, ``DCOLS`` instances
   * - mld_vpu_wwalk
     - the shared row end of the depthwise checks, walked one lane per cycle
   * - mld_vpu_wpar
     - parity check of the window stream, one bit per lane
   * - mld_vpu_lane
     - one epilogue lane, scale multiply and integer requantization, ``DCOLS + 1`` instances
   * - mld_vpu_lane_fp
     - FP bias add, residual add and output conversion of a lane
   * - mld_vpu_fadd
     - FP32 or INT32 adder in three stages
   * - mld_vpu_wr
     - staging writer
   * - mld_vpu_dump
     - checksum dump record

The window MACs reuse the array's fused multiply-add (mld_pea_fma) and the
identity walk reuses the checker's threshold comparator (mld_chk_cmp), so
the unit test builds those files as well. mld_vpu_fadd is the accumulator's
adder with one more register stage between the alignment and the add. The lane
constants and FP helper functions are in ``rtl/include/mld_vpu_lane.vh``.

``make eqy-vpu_split`` checks the flattened mld_vpu against the single-file
shell of commit ``1e9488f4bf7d`` with eqy at the reduced size (8 rows, 8
columns, 64 KiB). The old shell is taken from git and every other source from
your tree, so you can rerun the check after a change to the shell. The design
splits into 9,795 partitions, and those of the staging writer take several
minutes each, so plan on more than an hour with two jobs.

The issue handshake captures the tile record and the job's ``cmd_vcfg``
entry into the tile table, so you can change ``cmd_vcfg`` for the next job
while tiles of the last one are still in flight.

Input buffer and credits
------------------------

Each ``acc_out_valid`` row is written into the buffer, and ``vpu_credit``
pulses once when a row leaves it for the lanes. mld_feed starts with
``MLD_VPU_CREDITS`` credits, which is 256 rows at the full size and 112 at
the reduced size. The buffer is built from two single-port banks, even and
odd rows, behind mld_ram_sp. A read takes its bank first, and a row that
cannot be written because its bank is busy waits one cycle in a skid
register, so one row in and one row out per cycle are sustained. The banks
use ASAP7 macro shapes, 256 words of 256-bit data slices and a 32-bit tag at
the full size, and 64 words with a 21-bit tag at the reduced size. A row starts into the lanes only
when its slot's parameters are loaded and the result queue has room for
every row in the lanes.

Read port
---------

The 512-bit read port is shared by three clients. Parameter reads go first,
then depthwise weight rows, then residual rows. A 16-entry queue records the
client of every outstanding read, and the response is routed to that
client, because responses return in request order.

Parameters
----------

A tile with an epilogue reads its parameters when it is issued. The group
base is ``PBASE + (N0 >> 5) * 384``. INT tiles read bias, multiplier and
shift, FP tiles read bias and scale. Each vector is two 64-byte reads, and a
tile that spans two blocks reads the next group as well, so a tile costs 4,
6, 8 or 12 reads. At most 16 reads are outstanding. A poisoned word that
belongs to one of the tile's columns sets the tile's poison flag, and the
flag is sent with the tile-end record.

Epilogue arithmetic
-------------------

The lane chooses its function from the tile's A format and the job's output
format.

.. list-table::
   :header-rows: 1

   * - A format
     - Output format
     - Function
   * - INT8
     - INT8
     - integer requantization
   * - FP
     - E4M3, E5M2, BF16
     - FP scale, bias and conversion
   * - any
     - INT32, FP32
     - raw accumulator word, no parameters read
   * - INT8
     - an FP format
     - raw accumulator word (the validator must reject this pairing)
   * - FP
     - INT8
     - raw accumulator word (the validator must reject this pairing)

Integer requantization, with ``acc`` and ``bias`` as 32-bit words, ``mult``
as a signed 32-bit value and ``sh = shift[5:0]``:

1. ``s = (acc + bias) mod 2^32``, read as signed.
2. ``p = s * mult``, exact (64 bits).
3. ``q = p / 2^sh`` rounded to nearest with ties to even. ``sh = 0`` leaves
   ``p`` unchanged.
4. ``y = clamp(q + ZP, -128, 127)``.
5. With ReLU, ``y = max(y, ZP)``.
6. With clip, ``y = min(max(y, CLIP_LO), CLIP_HI)``.

FP epilogue, on FP32 bit patterns:

1. ``m = acc * scale`` in FP32 with round to nearest even.
2. ``t = m + bias`` in FP32 with round to nearest even.
3. With ReLU, a negative ``t`` or ``-0`` becomes ``+0``. NaN is kept.
4. ``t`` is converted to the output format with round to nearest even.

Subnormal inputs and results are kept in both FP32 steps. An exact zero sum
is ``+0`` unless both addends are negative. Infinity times zero and the sum of
opposite infinities give NaN.

.. list-table::
   :header-rows: 1

   * - Output
     - NaN
     - Infinity
     - Finite value beyond the largest
   * - BF16
     - ``0x7FC0``
     - kept, ``0x7F80`` with sign
     - ``0x7F7F`` with sign
   * - E4M3 (``float8_e4m3fn``)
     - ``0x7F``
     - ``0x7E`` with sign (448)
     - ``0x7E`` with sign (448)
   * - E5M2
     - ``0x7E``
     - kept, ``0x7C`` with sign
     - ``0x7B`` with sign (57344)

A finite value counts as beyond the largest when its rounded result would
exceed it, so 464 and above saturate to 448 in E4M3. The lane has a fixed
latency of 18 cycles (``MLD_VPU_LANE_LAT``), and a 32 by 32 multiplier in
16-bit pieces is shared by the integer product and the FP significand product.

Residual add
------------

With ``MLD_VC_RES`` set in the job's ``cmd_vcfg``, each output row reads its
residual row from ``SBASE + ROFS`` as doc/conv.rst defines it. mld_vpu_res
walks the residual tiles in issue order and reads 1, 2 or 4 port words per
row (narrow, BF16 or 32-bit output, doubled for a tile that spans two
blocks). It gathers each lane's element from its block position and queues
the row. At most ``MLD_VPU_RES_DEPTH = 4`` rows are queued or on their way.
A row enters the lanes only when the queue head belongs to its tile, and the
head leaves the queue as the row enters.

The residual element travels beside the row through the lane. The INT8 path
adds it in place of the zero point before the saturation. The FP path widens
it exactly to FP32 and adds it after the bias add in mld_vpu_fadd, so
ReLU and the conversion see ``t + r``. A raw output adds it in the same
adder, as a 32-bit integer for INT32 and in FP32 for FP32 (a NaN sum is
``0x7FC00000``). A poisoned residual word of one of the tile's columns sets
the tile's poison flag.

Window tiles
------------

A window tile (``OPK`` depthwise or pooling) takes no rows from mld_acc. Its
taps arrive on the ``feed_win_*`` stream in the order doc/units.rst gives,
and every lane runs a window MAC over the taps of its channel. A tap is
taken when ``feed_win_valid`` and ``vpu_win_ready`` are both high.
``vpu_win_ready`` is low until the tile's parameters and weights are in (a
pooling tile needs neither), and on the last tap of a data pixel it also
waits for room in the result queue and, with a residual, for the pixel's
residual row. A tap of a check pixel also waits for the identity walk of the
row before it (Depthwise checks).

.. list-table::
   :header-rows: 1

   * - Operation
     - Window MAC
     - Epilogue
   * - depthwise, INT8
     - 24 by 8 bit products, 32-bit wrapping sum, one tap per cycle
     - the tile's parameters, as a GEMM row
   * - depthwise, FP
     - fused multiply-add chain from +0 in mld_pea_fma
     - the tile's parameters, as a GEMM row
   * - max pooling
     - running maximum of the valid taps, zero without one, canonical NaN if a tap is NaN
     - bias 0 and multiplier 1, no zero point (INT8), or scale 1.0 and bias -0 (FP)
   * - average pooling, INT8
     - sum and count of the valid taps, quotient rounded to nearest even
     - bias 0 and multiplier 1, no zero point (INT8)
   * - average pooling, FP
     - FP32 sum from +0 in the multiply-add chain with unit weights
     - scale ``FP32(1/count)`` from a constant table, bias -0

The fused multiply-add has a three-cycle loop, so an FP depthwise or FP
average pooling tile takes one tap every three cycles. INT8 tiles and FP
max pooling take one tap per cycle. The INT8 quotient uses a constant
reciprocal table (``ceil(2^16/count)``), a floor product and a remainder
correction instead of a divider, which is exact for window sums of up to
nine INT8 taps.

Each data pixel leaves its MAC ``MLD_VPU_WMAC_LAT = 8`` cycles after its
last tap and enters the epilogue as output row ``m``, its pixel index in the
tile, so the staging writer places it like a GEMM row. A pixel has priority
over a buffer row, and a buffer row waits while any window pixel is between
its last tap and the epilogue. This keeps the residual queue in row order.

mld_vpu reads the ``KH*KW`` weight rows of a depthwise tile from ``BBASE``
when the tile is issued and keeps them per slot. The store is built from
flip-flops, ``MLD_SLOTS * 9 * DCOLS`` elements of 16 bits (18,432 bits at the
full size), because every tap reads one whole row of it. After the last row it adds
each lane's weights in ascending tap order, one FP32 add (or integer add)
every three cycles. This tap sum, formed from the weights as read, is the
expected result of the ones pixel.

Depthwise checks
----------------

For a depthwise tile with check rows every lane checks every output row. The
work is split between the lanes, which keep what runs at the pixel rate, and
one walk (mld_vpu_wwalk) that does the row-end work for all of them, one lane
per cycle in ascending lane order.

Each lane (mld_vpu_wchk) adds the raw pixel results into four partial sums
by ``ox mod 4`` in mld_vpu_fadd (three cycles, so a partial sum is updated at
most every four cycles). They start again after every row, with a
non-finite flag each. The lane keeps the window-sum pixel's result (right
side) and the absolute-sum pixel's result (magnitude) as they arrive, and
compares the ones pixel's result with the tap sum at once, keeping one bit.
Two cycles after the row's last check pixel leaves the MACs, when the last
partial update has landed, every lane copies its four partial sums into a
chain register, and the flags of the partial sums the row reached into one
non-finite bit.

The chain registers pass their contents one lane down every cycle, so lane
``c`` reaches lane 0 ``c + 1`` cycles after the snapshot, and the walk takes
it from there. The walk combines the partial sums as ``(S0 + S1) + (S2 +
S3)``, a partial sum that no pixel of the row reached counting as zero,
and compares the left side with the lane's right side in mld_chk_cmp, using
the magnitude and ``kappa_dw`` and ``n_dw`` of the tile. The check results of
the lanes move one lane down after each comparison, so every lane meets its
left side. An INT row must match exactly. The walk collects the row's
verdict from the tile's ``NCOLS`` lanes, the first failing lane of the walk
being the lowest one.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycles after the row's last tap is taken
   * - last check pixel leaves the MACs
     - ``MLD_VPU_WMAC_LAT`` (8)
   * - snapshot into the chain
     - 10
   * - lane ``c`` compared
     - ``c + 17``
   * - row verdict to the tile table
     - ``DCOLS + 22`` (54 at full size, 30 at the reduced size)

The tile end waits for the verdicts of all its rows, so no byte of a failing
tile is stored. The lanes keep a row's check results until the walk has
compared the last lane. The first check-pixel tap of the next checked row
is therefore taken at least ``DCOLS + 8`` cycles after the last tap of the row
before it (40 at full size, 16 at the reduced size), and ``vpu_win_ready``
stays low for it until then. Data taps never wait for the walk. A row whose
data taps take fewer cycles than that waits the difference, once per row.

.. list-table::
   :header-rows: 1

   * - Row, full size, taps at full rate
     - Cycles from the row's first data tap to its first check tap
     - Wait for the walk per row
   * - 1x1 INT8, ``OW`` 30, 34, 38, with the window sums ready at once
     - 30, 34, 38
     - 9, 5, 1
   * - 1x1 INT8, ``OW`` 30, 34, 38, with the 14-cycle wait for the window sums (doc/feed.rst)
     - 44, 48, 52
     - 0
   * - 3x3 INT8, ``OW`` 30 or more
     - 270 or more
     - 0
   * - any FP row with ``OW`` of 13 or more
     - 39 or more
     - 0

.. list-table::
   :header-rows: 1

   * - Outcome in a lane
     - Effect on the tile
   * - identity or weight check fails
     - ``vpu_tend_lane_ok`` clear, lane reported on ``vpu_tend_lane``
   * - FP check not evaluable, or the row read a NaN or an infinity
     - ``vpu_tend_dexc`` set
   * - check lane mismatch
     - ``vpu_tend_lane_ok`` clear, lane reported on ``vpu_tend_lane``

Only the tile's ``NCOLS`` lanes count. A stuck weight input corrupts the data
and window-sum pixels alike and passes the identity, so only the weight
check catches it, and only when it changes the lane's sum of taps. A stuck
data input fails the identity.

The bound checker asserts that the walk has taken the last lane of a row
before the next snapshot, that the chain is empty when a snapshot enters it,
that no partial update lands in the snapshot cycle, that no check result is
loaded while the walk still needs the lanes' check results, that every
checked row gets its verdict, and that no check tap is taken within
``DCOLS + 8`` cycles of the last tap of a checked row.

Stream parity
-------------

mld_vpu_wpar forms the parity of every lane operand it takes from the window
stream and compares it with ``feed_win_par``, for every transfer of every
window tile. Its verdict, with the lowest mismatching lane of the tile's
``NCOLS`` lanes, is registered two cycles after the transfer. A mismatch
clears ``vpu_tend_lane_ok`` and reports the lane on ``vpu_tend_lane`` when
no other check of the run has reported one. The tile is marked streamed only
when the verdict of its last transfer is in, so the tile-end record always
includes it. The rule is in doc/conv.rst.

Check lane
----------

The check lane is a complete lane whose input on row ``r`` is lane
``r mod DCOLS`` with that lane's parameters. Its result is compared with
that lane's result when the lane is one of the tile's ``NCOLS`` columns. For
a window tile the check lane also runs its own window MAC on lane
``m mod DCOLS``'s taps for pixel ``m``, check pixels included, and its raw
result is compared with that lane's. A mismatch clears ``vpu_tend_lane_ok``
for the run, which mld_rcv treats as an unlocated fault. ``DCOLS`` must be a
power of two.

Staging writes
--------------

Row ``r`` of a tile goes to ``SBASE + r * 32 * obytes``, with ``obytes`` 1
for INT8, E4M3 and E5M2, 2 for BF16 and 4 for INT32 and FP32. Lane ``j`` sits
at block position ``(N0 mod 32) + j``. Positions 32 to 62 go to the second
image at ``SBASE + MROWS * 32 * obytes``. ``SBASE`` must be 64-byte aligned.
Every write is a full 64-byte port word with lane masks that cover the tile's
columns, so a masked 32-bit lane can also carry bytes of columns outside the
tile. The store must use its byte strobes for those.

.. list-table::
   :header-rows: 1

   * - Output
     - Bytes per row
     - Writes per row and block
     - Rows per cycle
   * - INT8, E4M3, E5M2
     - 32
     - 1 (half a port word)
     - 1
   * - BF16
     - 64
     - 1
     - 1
   * - INT32, FP32
     - 128
     - 2
     - 1/2

A tile that spans two blocks doubles the writes per row and halves the rate.

Checksum dump
-------------

When a tile has ``DUMP`` and ``CHKEN`` set, mld_vpu builds the tile's 4096-byte
dump record in the staging buffer at ``SBASE + DBASE``, where ``DBASE`` from
``cmd_vcfg`` is an offset from the tile's staging base. The planner sets it to
``2 * M_t * 32 * obytes``, just past the two images, and it must be 64-byte
aligned. mld_vpu writes all 64 lines of the record with full lane masks, so
you get zeros wherever no dump word lands even though the staging buffer
still holds data of earlier tiles.

mld_chk sends ``2M + 2N + 3`` words in index order, with ``M = MROWS`` and
``N = NCOLS``. Each index is placed at this record word:

.. list-table::
   :header-rows: 1

   * - Checker index
     - Record word
   * - ``i`` (0 to M-1)
     - ``i``
   * - ``M + i``
     - ``256 + i``
   * - ``2M + j`` (0 to N-1)
     - ``512 + j``
   * - ``2M + N``
     - ``512 + DCOLS``
   * - ``2M + N + 1 + j``
     - ``576 + j``
   * - ``2M + 2N + 1``
     - ``576 + DCOLS``
   * - ``2M + 2N + 2``
     - ``577 + DCOLS``

Word ``512 + DCOLS + 1`` (the checksum row at the magnitude column) gets no
dump word and stays zero, as do the words between ``N`` and ``DCOLS`` in
both row groups. Index ``2M + 2N + 2`` closes the record.

The mapping takes two register stages after the checker port. Because record
words rise with the index, one line register is enough. It is queued when
the next word falls in a later line and when it holds the record's last
word. The dump queue holds 16 lines, and only lines that carry words enter
it. On the port side the record is walked from line 0 to 63. A line that
matches the queue head is written with its words, and every other line is
written as zeros. After the last queued line the walk fills the remaining
lines up to 63. Dump lines go ahead of row writes, so a dumped tile takes at
least 64 port cycles away from the rows.

mld_chk must send the words of one record in ascending index order and must
not interleave two records. A line that finds the queue full is dropped and
written as zeros, the run ends with ``vpu_tend_wacc`` clear and the bound
checker flags it. With records spaced as mld_chk spaces them (the next
tile's rows and the 12-cycle latency between records) the queue stayed at 6
lines or fewer in the unit test.

Because the record sits in the slot's staging buffer, mld_cmd must store it
before the next tile of that slot is issued. The tile-end record already
implies this, because it comes only after all 64 lines have been accepted.

Tile-end record
---------------

A run ends when every row write and every dump line of the tile has been
accepted by the scratchpad.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``vpu_tend_lane_ok``
     - no check lane mismatch, depthwise check failure or stream parity mismatch
   * - ``vpu_tend_wcount``
     - port writes accepted for the run, rows and dump lines
   * - ``vpu_tend_wacc``
     - writes accepted equal writes made, and no dump line dropped
   * - ``vpu_tend_poison``
     - a parameter, weight or residual word of the tile was poisoned
   * - ``vpu_tend_lane[7:0]``
     - first failing lane of the run, ``0xFF`` when none failed
   * - ``vpu_tend_dexc``
     - a depthwise check was not evaluable (data exception)

The expected count that mld_rcv and mld_saf compare with is
``MROWS * blocks * (2 for INT32 and FP32, else 1)``, plus 64 for a GEMM or
convolution tile with ``DUMP`` and ``CHKEN`` set. A window tile writes no
dump record. ``mld_vpu_writes`` in mld_vpu_defs.vh computes it.
``vpu_row_valid`` pulses once per row leaving the lanes and ``vpu_wr_slot``
names the slot of every write, dump lines included.

Ports added for window tiles
----------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``cmd_ccfg[2*MLD_CCFG_W]``
     - in
     - window geometry of both job tags
   * - ``feed_win_valid``, ``feed_win_slot``, ``feed_win_kind``, ``feed_win_tap``
     - in
     - window tap and its slot, pixel kind and tap index
   * - ``feed_win_plast``, ``feed_win_rlast``, ``feed_win_tlast``
     - in
     - last tap of the pixel, the output row and the tile
   * - ``feed_win_data[DCOLS*MLD_WOP_W]``
     - in
     - one wide operand per lane
   * - ``feed_win_par[DCOLS]``
     - in
     - even parity of each lane operand, formed in mld_feed_win
   * - ``vpu_win_ready``
     - out
     - tap taken
   * - ``vpu_tend_lane[7:0]``, ``vpu_tend_dexc``
     - out
     - tile-end fields above

Verification
------------

``make test-vpu_unit`` generates 240 tiles with dv/vpu/gen_vpu_cases.py.
Their expected bytes come from dv/vpu/vpu_ref.py, which was written from
doc/vpu.rst and doc/conv.rst (NumPy FP32 arithmetic, ml_dtypes conversions,
exact rational arithmetic for the fused multiply-add chains and the
identity threshold). 170 tiles are GEMM tiles (51 of them with a residual in
every output format) and 70 are window tiles. The testbench streams the
window taps with random gaps (the 1x1 depthwise tiles of the walk cases at
full rate), models both scratchpad ports with random
backpressure and read latency, and stops with a failure after 2,000,000
cycles. It checks the following for every tile.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - every staging byte against the reference
     - pass, all six output formats, residual add in each of them
   * - pooling 2x2 stride 2 and 3x3 stride 1 with padding, max and average, INT8, BF16, E4M3 and E5M2
     - pass
   * - depthwise 3x3 in INT8, BF16, E4M3 and E5M2, with and without check rows and residual
     - pass, every row checked, no false alarm
   * - depthwise row that reads an infinity
     - ``vpu_tend_dexc`` set as the reference predicts
   * - stuck-at-1 bit forced on one lane's weight input (``u_wmac.weight_in``)
     - tile fails with that lane and the identity passes (4 tiles). The weight check fails in the 3 tiles where the reference finds that the stuck bit changes the lane's tap sum. In the fourth the changes cancel and only the check lane catches the fault
   * - stuck-at-1 bit forced on one lane's data input (``u_wmac.data_in``)
     - tile fails with that lane, the identity fails (4 tiles)
   * - stuck-at-1 data bit on lane 0, on the last lane, on both, or on lanes 5 and 6, in 1x1 INT8 and E4M3 rows at full rate and 3x3 INT8 rows
     - tile fails with the lowest failing lane of the first failing row, as the reference predicts from the stuck operands (10 tiles). A tile with two stuck lanes has fewer pixels than the higher lane's number, so the check lane cannot report that lane ahead of the walk
   * - an infinite input in one lane while a stuck data bit fails the last lane, 1x1 BF16
     - ``vpu_tend_dexc`` set and the last lane reported (2 tiles)
   * - wait of every checked row's check taps behind the walk
     - equal to ``DCOLS + 8`` less the cycles since the last tap of the row before, or zero. 13 of 92 checked rows waited, 119 cycles in all and at most 13 of the bound 15. At full rate a 1x1 INT8 row of width 2 that follows another row waited 13 cycles, as ``DCOLS + 7 - OW`` gives, and rows of width 12 did not wait
   * - all 4096 bytes of every dump record, zeros included
     - pass, some with ``DBASE`` beyond the images
   * - no byte written outside the tile's images and dump record
     - pass
   * - write count against the formula, every write accepted
     - pass
   * - credits back to the full count after each group, buffer filled to zero credits
     - pass
   * - one bit of one lane flipped on one transfer of a pooling tile, after its parity was formed
     - tile fails with that lane (4 tiles)
   * - check lane spoiled on one row of marked tiles
     - ``vpu_tend_lane_ok`` clear and the spoiled lane reported, on exactly those tiles
   * - poisoned parameter or residual word
     - ``vpu_tend_poison`` set on exactly those tiles

The bound checker also asserts the rules of the identity walk (Depthwise
checks), that window taps hold until taken, that FP
taps keep their three-cycle spacing, that buffer rows and window pixels
never enter the lanes together, that a residual row leaves the queue only
for its own tile, that every read response has a recorded client, and that
every row leaves the lanes with the slot and row index it entered with.

The unit testbench runs window tiles at the reduced size only. At the full
size, mld_vpu runs fault-free depthwise tiles in the top-level tests of
``make test-full`` (``top_dw_cost_full``, ``top_dw_walk_short_int8_full``,
``top_dw_walk_short_bf16_full`` and ``top_dw_walk_fp_threshold_full``) and
depthwise and pooling jobs in the full-size random sweeps
(doc/verification.rst). No window fault is forced at the full size.

Timing
------

``make syn-unit`` maps single modules to ASAP7 at the slow corner with a
2.5 ns clock, before placement. The mapper is given the port drive and the
flop load, as in ``make synth``, so high-fanout nets are buffered. The slack
below is flop to flop. The asynchronous reset is reported apart, because it
is not buffered before placement. You can time a module with the file lists
in ``syn/``, for example
``make syn-unit SYN_TOP=mld_vpu_lane SYN_FILES=syn/vpu_lane.f``.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Worst slack
     - Worst path
   * - mld_vpu_wmac
     - 7,822
     - +379 ps
     - alignment shift of the FP product in mld_pea_fma
   * - mld_vpu_lane
     - 19,822
     - +661 ps
     - FP packing into the output register

An earlier run of mld_vpu_lane (-20 ps) mapped without the port drive and
flop load. Its failing path started at the rounding amount of stage 6, a
single flop that drives every shifter of stage 7a, and spent 1.3 ns in its
unbuffered fanout. The latency of the lane is unchanged.

The depthwise window checks are timed as full-size blocks with
``make synth-vpu_wchk`` and ``make synth-vpu_wwalk`` (doc/implementation.rst,
Full-size synthesis), with the port budgets of ``syn/pnr/constraint.sdc``.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Area (um2)
     - Worst slack
     - Worst path
   * - mld_vpu_wchk, per lane before the walk (32 in the design, commit ``420f62ea2118``)
     - 18,533
     - 2,624
     - +339 ps
     - within the lane's own combine and mld_chk_cmp
   * - mld_vpu_wchk, per lane with the walk (32 in the design, commit ``82092fc91d66``)
     - 3,176
     - 467
     - +458 ps
     - partial sum select ``wc_part``, through its 500 ps input budget, into the adder
   * - mld_vpu_wwalk (1 in the design, commit ``82092fc91d66``)
     - 15,033
     - 1,925
     - +27 ps
     - magnitude from lane 0's chain register into mld_chk_cmp. The block gives the port the 500 ps input budget, although in the design it comes straight from a register of lane 0

The 32 lanes, the walk and mld_vpu_wpar (221 um2) come to 17,097 um2,
against 84,178 um2 with the row-end work in every lane. Each lane holds 557
flops, 228 of them in its adder and 128 in its chain register. The chain
registers and their merge gates take about 1,860 um2 of the lanes. Without them the walk would need a select over the
lanes' partial sums, and the next row's first partial update would have to
wait until the walk had read the last lane. That costs a 1x1 INT8 row about
``DCOLS - 2`` cycles (30 at full size, which takes a row of width 30 from 46
to about 76 cycles behind the present wait for the window sums) and a 3x3
INT8 row about 22 cycles. The chain keeps the wait to the rows that are
shorter than the walk.
