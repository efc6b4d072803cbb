Post-processor
==============

mld_vpu takes the finished data rows of each tile from mld_acc, applies the
epilogue in ``DCOLS`` lanes and writes the results into the tile's staging
image in the scratchpad. A rotating check lane repeats one lane's work on
every row. The unit also writes the checksum dump and sends mld_rcv a
tile-end record for every run.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - mld_vpu_ibuf
     - input buffer of ``MLD_VPU_CREDITS = 2*L*ROWS + 64`` rows
   * - mld_vpu_param
     - parameter fetch into per-slot registers
   * - mld_vpu_lane
     - one lane of the epilogue, ``DCOLS + 1`` instances
   * - mld_vpu
     - tile table, result queue, staging writer, dump lines and tile-end records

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
latency of 13 cycles (``MLD_VPU_LANE_LAT``), and a 32 by 32 multiplier in
16-bit pieces is shared by the integer product and the FP significand product.

Check lane
----------

The check lane is a complete lane whose input on row ``r`` is lane
``r mod DCOLS`` with that lane's parameters. Its result is compared with
that lane's result when the lane is one of the tile's ``NCOLS`` columns. A
mismatch clears ``vpu_tend_lane_ok`` for the run, which mld_rcv treats as an
unlocated fault. ``DCOLS`` must be a power of two.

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
     - no check lane mismatch
   * - ``vpu_tend_wcount``
     - port writes accepted for the run, rows and dump lines
   * - ``vpu_tend_wacc``
     - writes accepted equal writes made, and no dump line dropped
   * - ``vpu_tend_poison``
     - a parameter word of the tile was poisoned

The expected count that mld_rcv and mld_saf compare with is
``MROWS * blocks * (2 for INT32 and FP32, else 1)``, plus 64 for a tile with
``DUMP`` and ``CHKEN`` set. ``mld_vpu_writes`` in mld_vpu_defs.vh computes it.
``vpu_row_valid`` pulses once per row leaving the lanes and ``vpu_wr_slot``
names the slot of every write, dump lines included.

Not yet built
-------------

Residual add, pooling and depthwise convolution are not built. A residual
term would enter each lane after the FP add and after the zero point, and
its rows would come through the read port beside the parameters.

Verification
------------

``make test-vpu_unit`` generates 200 tiles with dv/vpu/gen_vpu_cases.py,
whose expected bytes come from dv/vpu/vpu_ref.py (NumPy FP32 arithmetic and
ml_dtypes conversions, and the dump record built from the checker's index
table). About a quarter of the tiles carry a dump. The testbench models both
scratchpad ports with random backpressure and read latency and checks the
following for every tile.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - every staging byte against the reference
     - pass on 200 tiles of all six output formats, with NaN, infinities, subnormals and overflow
   * - all 4096 bytes of every dump record, zeros included
     - pass on 50 dumped tiles, some with ``DBASE`` beyond the images
   * - no byte written outside the tile's images and dump record
     - pass
   * - write count against the formula, every write accepted
     - pass
   * - credits back to the full count after each group, buffer filled to zero credits
     - pass
   * - check lane spoiled on one row of marked tiles
     - ``vpu_tend_lane_ok`` clear on exactly those tiles
   * - poisoned parameter word
     - ``vpu_tend_poison`` set on exactly those tiles

A rounding fault planted in the lane (sticky bit ignored) fails this test
with 19 errors. Two planted dump faults fail it on all 50 dumped tiles: zero
lines that carry the queue head's data instead of zeros, and the last word
placed one word too far. The same testbench at the full size (60 tiles from
``--dcols 32``) passed once by hand. It is not in ``make test`` because its
build takes about two minutes.

No timing run has been made. Mapped to generic gates by Yosys, the deepest
register-to-register path of a lane is the 48-bit sum of the partial
products (83 gate levels), and every rounding stage is shallower.
