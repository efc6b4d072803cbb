Operand feed and checksum encoder
=================================

mld_feed reads each issued tile's operands from the scratchpad, unpacks them
into the narrow operand, loads the weights into the array and drives the
skewed activation rows. mld_cse sits beside it in mld_top, taps the unpacked
weight and activation rows before the skew, and returns the checksum weights
and the check rows. Every signal between the two is named ``feed_*`` or
``cse_*`` and mld_top connects them by identical names.

Structure
---------

The pass sequencer (mld_feed_seq) accepts a tile on the issue handshake,
checks the K-slice counts and hands one pass at a time to the weight loader
(mld_feed_wld). The weight loader reads the B rows, sends them through
mld_cse and loads them with their checksum weights. When a pass's last weight
row is loaded, its descriptor moves to the row unit (mld_feed_row), whose
address generator (mld_feed_agen) reads the A rows. The row unit then issues
the data rows, the check rows and the parity slot. mld_saf can instantiate a
second mld_feed_seq on the same inputs and compare ``feed_seq_state``, which
holds ``{k0[12:0], passes in flight[1:0], buffer, state[1:0]}``.

Addresses
---------

Every scratchpad request is a 64-byte aligned address. An 8-bit A or B row is
32 bytes, so address bit 5 of the row selects the half of the returned word.
In the reduced build a pass is 8 deep, so the A row of one K-slice serves four
passes at element offset ``k0 mod 32``. The B stripe starts at element
``N0 mod 32`` of the block at ``BBASE``. When ``(N0 mod 32) + NCOLS`` exceeds
32, the row is assembled from two reads, the second from ``BBASE2``. Note that
``BOFF`` is not read, because it must equal ``N0 mod 32``.

Pass timing
-----------

Every pass loads all ``ROWS`` weight rows into buffer ``pass mod 2``, where
the pass count runs on across tile boundaries. Rows at k past ``KLEN`` carry
the skip bit in every column and in both checksum weights. The rules below
hold at row-0 timing and are asserted by the bound checker.

* A pass is launched only while fewer than two passes are in flight, so its
  weights enter buffer ``pass mod 2`` after the last row of the pass two
  earlier has entered row 0.
* The first data row of a pass enters only after every weight row of that
  pass has been loaded, which is at least ``ROWS`` cycles after the first.
* A pass is launched only when ``cmd_a_slices[{TAG, ABUF}]`` and
  ``cmd_b_slices[{TAG, BBUF}]`` both exceed the pass index ``k0 / ROWS``,
  because the counts are in K-slices of ``ROWS`` rows.
* Two rows that enter on consecutive cycles always have accumulator rows of
  different parity. A pass with an odd number of rows is followed by one idle
  slot.

The weight path through mld_cse has a fixed latency of ``3 * DCOLS/4 + 8``
cycles, so a pass's weight load takes about ``ROWS`` plus that latency plus
the read latency. Passes of 64 rows or more hide it completely.

Rows
----

Data row ``m`` of a pass has accumulator row ``m``. When ``CHKEN`` is set the
check rows follow at rows ``MROWS``, ``MROWS+1`` and so on.

.. list-table::
   :header-rows: 1

   * - Mode
     - Check rows in order
   * - INT8
     - DIG0, DIG1, WCHK
   * - FP
     - DIG0, DIG1, DIG2, MAG, WCHK

A lane whose k is past ``KLEN`` carries the skip bit in every row. The MAG row
sets the magnitude row bit of every lane. In FP mode the check rows wait for
the interleaved column sums, which adds about 14 cycles after the last data
row of each pass. In INT8 mode the check rows follow the data rows directly.
If a column sum is a NaN or an infinity, DIG0 carries it and DIG1 and DIG2
are zero.

Credits
-------

Data rows of a tile's last pass are issued only against credits from mld_vpu.
The initial count is

``MLD_VPU_CREDITS = 2 * L * ROWS + 64``

which is 256 at full size and 112 in the reduced build. Each ``vpu_credit``
pulse returns one credit. Check rows need no credit.

Weight sums
-----------

mld_cse forms, for every logical column ``0 .. DCOLS+1``, the interleaved sum
over k of the weights loaded and the sum of their absolute values. Column
``DCOLS`` sums the checksum weights and column ``DCOLS+1`` the magnitude
weights. INT8 sums are exact and wrap modulo 2^32. The record leaves on
``cse_wsum_valid`` one cycle after the last data row of the tile's last pass
has been tapped, or as soon as the sums are complete if that is later.
``cse_nonfinite`` covers every valid A and B operand of the tile. Up to two
finished records are queued. While the sums of a finished tile are being
combined (about ``3 * DCOLS/4 + 20`` cycles), mld_cse holds off the next
tile's weight rows with ``cse_wrow_ready``.

Poison
------

A read response with a poison bit set on a 32-bit lane that holds a valid
element is reported on ``feed_poison_valid`` with the tile's slot and the
aligned request address. Feeding continues. A weight report that collides with
an activation report is held for one cycle. If a third report arrives in that
cycle, the held weight report is lost, but the first report of a burst always
appears.

Feed and encoder ports
----------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``feed_cse_wrow_valid``
     - 1
     - unpacked weight row, taken only while ``cse_wrow_ready`` is high
   * - ``feed_cse_wrow``
     - ``DCOLS*MLD_OP_W``
     - narrow weights of logical columns 0 to ``DCOLS-1``
   * - ``feed_cse_wrow_int``, ``_first``, ``_last``, ``_slot``
     - 1, 1, 1, 2
     - INT mode, first and last weight row of the tile, slot
   * - ``cse_wrow_ready``
     - 1
     - encoder can take a weight row
   * - ``cse_wide_valid``, ``cse_wide``
     - 1, ``2*MLD_WOP_W``
     - checksum and magnitude weights of the next weight row, in order
   * - ``feed_cse_arow_valid``, ``feed_cse_arow``
     - 1, ``ROWS*MLD_OP_W``
     - unpacked data row, before the skew
   * - ``feed_cse_arow_int``, ``_first``, ``_last``, ``_chk``, ``_tend``
     - 1 each
     - INT mode, first and last data row of the pass, check rows wanted, last data row of the tile
   * - ``cse_chk_valid``
     - 1
     - check rows of the current pass are ready
   * - ``cse_chk_row``
     - ``5*ROWS*MLD_OP_W``
     - DIG0, DIG1, DIG2, MAG and WCHK rows, lowest first

Results
-------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Result
   * - ``feed_unit``
     - ten tiles in the reduced build (INT8, E4M3, E5M2, BF16 and mixed, edge sizes, two-block stripes, checks off, NaN and infinity, poison) against the Python model, with the bound assertions
     - pass
   * - ``feed_fadd``
     - 20,000 FP32 additions in both rounding modes against softfloat
     - pass

With ports at full rate and a fixed read latency of four cycles, an INT8 tile
of 64 rows and K of 64 issues its 536 rows in 543 cycles, which is one row per
cycle plus the seven parity slots. With a read latency that varies from 3 to 6
cycles the same tile takes 588 cycles.
