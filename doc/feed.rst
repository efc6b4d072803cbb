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
checks the slice counts and hands one pass at a time to the weight loader
(mld_feed_wld). The weight loader reads the B rows, sends them through
mld_cse and loads them with their checksum weights. When a pass's first
weight row is loaded, its descriptor moves to the row unit (mld_feed_row),
whose address generator (mld_feed_agen) starts reading the A rows. The row
unit issues the data rows once the last weight row is loaded and then hands
the pass to its check stage, which issues the check rows. mld_saf can instantiate a second mld_feed_seq on the same inputs and
compare ``feed_seq_state``, which holds
``{k0[12:0], passes in flight[1:0], buffer, state[1:0]}``. The sequencer
spends one setup cycle on every tile before its first pass.

Addresses
---------

Every scratchpad request is a 64-byte aligned address. An 8-bit A or B row is
32 bytes, so address bit 5 of the row selects the half of the returned word.
In the reduced build a pass is 8 deep, so the A row of one K-slice serves four
passes at element offset ``k0 mod 32``. The B stripe starts at element
``N0 mod 32`` of the block at ``BBASE``. When ``(N0 mod 32) + NCOLS`` exceeds
32, the row is assembled from two reads, the second from ``BBASE2``. Note that
``BOFF`` is not read, because it must equal ``N0 mod 32``.

Convolution rows
----------------

A convolution tile (``OPK`` is ``MLD_OPK_CONV``) is fed as the GEMM of
doc/conv.rst, and its A rows are generated from the input band in the native
layout (im2col). The sequencer walks the reduction index with the channel
group innermost, then ``kw``, then ``kh``. A pass covers ``ROWS`` values of k
inside one 32-element slice, so it reads one channel group at one tap, and in
the reduced build it takes the elements from ``k0 mod 32`` onward of each
pixel row, as for GEMM.

Data row ``m`` of a pass is the output pixel ``(m div OW, m mod OW)`` of the
tile, and it reads the input pixel

``iy = IY0 + (m div OW)*SH + kh*DH`` and ``ix = (m mod OW)*SW - PL + kw*DW``

at ``ABASE + g*ASTR + ((iy - IYLO)*W + ix) * 32 * esize(A)`` for channel
group ``g``. A row whose ``iy`` or ``ix`` lies outside the input is masked: it
issues no scratchpad read and enters the array with the skip bit in every
lane. In the last channel group the lanes of channels ``C`` and above carry
the skip bit in every row, and their weight rows are skipped like rows past
``KLEN``, with no read. A masked element adds no term and stays out of every
checksum, because mld_cse ignores every operand with the skip bit.

No row needs a multiplier. In its setup cycle the sequencer forms the byte
steps of the tile, ``SH`` and ``DH`` times the row pitch ``W * 32 * esize(A)``
and the start offset of the band, each as a sum of at most three shifted
terms. The pass start address then moves by one add per channel group or tap,
and the address generator steps ``ox`` by ``SW * 32 * esize(A)`` bytes and
wraps to the next output row with one add.

The sequencer takes the geometry from ``cmd_ccfg`` on the issue handshake,
using the record of the tile's ``TAG``, so you must keep that record valid
until the tile has been issued. It uses ``H``, ``W``, ``OW``, ``KW``, ``SH``, ``SW``, ``DH``,
``DW``, ``PL``, ``CG`` and ``CLAST``. ``KH`` is not needed, because ``KLEN``
(``KH * KW * CG * 32``) ends the passes. The weights are read as GEMM B rows
of this ``K``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``cmd_ccfg``
     - ``2*MLD_CCFG_W``
     - window geometry of each job tag (``MLD_CC_*`` record), from mld_cmd

Pass timing
-----------

Every pass loads all ``ROWS`` weight rows into buffer ``pass mod 2``, where
the pass count runs on across tile boundaries. Rows at k past ``KLEN`` carry
the skip bit in every column and in both checksum weights. The rules below
hold at row-0 timing and are asserted by the bound checker.

* A pass's first weight row enters buffer ``pass mod 2`` only after the last
  row of the pass two earlier on that buffer, check rows included, has
  entered row 0.
* The first data row of a pass enters only after every weight row of that
  pass has been loaded, which is at least ``ROWS`` cycles after the first.
* A GEMM pass is launched only when ``cmd_a_slices[{TAG, ABUF}]`` and
  ``cmd_b_slices[{TAG, BBUF}]`` both exceed the pass index ``k0 / ROWS``,
  because the counts are in K-slices of ``ROWS`` rows. A convolution pass of
  channel group ``g`` needs ``cmd_a_slices`` above ``g`` instead, because that
  count is in channel groups of the band.
* Two rows that enter on consecutive cycles always have accumulator rows of
  different parity. The row unit leaves a cycle idle when the next row would
  break this rule, which costs one cycle for every pass with an odd number of
  rows.

Up to three passes are in flight. The third reads its weight rows and sends
them through mld_cse while the two earlier passes still own the buffers, and
its rows wait in the weight loader, with their checksum weights, until the
pass two earlier has finished. The weight path through mld_cse has a fixed
latency of ``3 * DCOLS/4 + 8`` cycles, which the prefetch hides together with
the read latency, so a short pass costs only the ``ROWS`` cycles in which the
array takes the next pass's weights.

Rows
----

Data row ``m`` of a pass has accumulator row ``m``. When ``CHKEN`` is set the
check rows follow at rows ``MROWS``, ``MROWS+1`` and so on.

.. list-table::
   :header-rows: 1

   * - Mode
     - Check rows in order
   * - INT8
     - DIG0, DIG1, WCHK, WABS
   * - FP
     - DIG0, DIG1, DIG2, MAG, WCHK, WABS

A lane with no term in any data row of the pass (k past ``KLEN``, a masked
channel, or every row masked) carries the skip bit in every digit and MAG
row. The WCHK and WABS rows skip only the lanes without a weight (k past
``KLEN`` or a masked channel), because the weight sums of mld_cse hold every
loaded weight, also in a convolution pass whose rows all read padding. The
WABS row repeats the WCHK lanes. The MAG and WABS rows set the magnitude row
bit of every lane, so the PEs multiply by the weight's absolute value. If a column sum is a NaN or
an infinity, DIG0 carries it and DIG1 and DIG2 are zero.

When a pass has issued its last data row, it moves to the check stage, which
holds one pass and issues its check rows as soon as mld_cse has formed them.
Check rows go ahead of data rows, so that the pass's weight buffer is freed
early. INT8 check rows are ready in the cycle after the last data row. FP
check rows are ready 14 cycles after it (``MLD_CSE_CMB_FIN +
MLD_CSE_ADD_LAT + 2``), because mld_cse first combines its four partial sums.

While an FP pass waits in the check stage, the next pass may already issue
its data rows if it is an FP pass of the same tile. Its first data row enters
no earlier than 10 cycles (``MLD_CSE_CMB_FIN + 1``) after the last data row
of the waiting pass, because mld_cse takes no FP term while it combines. Any
other pass waits until the check stage is empty. An INT8 pass must wait
because mld_cse switches its check rows to INT8 on the first INT8 data row,
and the next tile must wait so that mld_acc never forwards the rows of two
tiles interleaved. A pass's last data row also waits for an empty check
stage. The check rows are therefore issued among the data rows of the next
pass, each with the buffer select, slot and pass flags of its own pass. The
check stage forms the skip bits of the check rows from its own pass's data
rows, because the lane flags of mld_cse already follow the next pass by then.

Read data queues
----------------

Each of the three streams (weight loader, row unit, window stream) keeps its
scratchpad responses in a read data queue ``u_data`` of 8 words of 528 bits
(512 data bits and 16 poison bits). The scratchpad response has no ready, so
each stream reserves an entry before it sends a read and counts reads in
flight or queued against the depth of 8.

The queue is an ``mld_fifo_ram`` with the ports and timing of ``mld_fifo``.
A word pushed into an empty queue is at the output in the next cycle, and one
push and one pop can be made in every cycle. The head word and the word
behind it are held in flops, and the other six entries are held in an
``mld_ram_dp`` one-write one-read RAM. When the two output flops cannot take
a pushed word, it is written into the RAM and read back two cycles before
the flops need it, which hides the one-cycle read latency of the RAM. In the
ASAP7 build the RAM of each queue is 12 fakeregfile_32x46 macros (36 in the
unit), and otherwise it is a behavioural model. The areas are listed in
doc/implementation.rst (Feed read data queues).

.. list-table::
   :header-rows: 1

   * - Part of ``mld_fifo_ram``
     - Entries
     - Held in
   * - Output queue
     - 2
     - flops, head word at ``out_data``
   * - Word in flight
     - 0 or 1
     - RAM output, written into the output queue in the next cycle
   * - RAM
     - up to ``DEPTH - 2``
     - ``mld_ram_dp``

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
aligned request address. Feeding continues. The array row reader, the window
unit and the weight reader can each report in the same cycle, and one report
leaves per cycle, so the reports wait in one entry per slot. The entries are
sent in rotating slot order, starting after the slot sent last, which bounds
the wait to ``MLD_SLOTS - 1`` cycles. A report for a slot that already waits
is merged into the waiting entry, which keeps the first address, because the
slot is poisoned either way. Reports of one slot in the same cycle are taken
in the order array row reader, window unit, weight reader. No poisoned slot
goes unreported.

Window stream
-------------

Depthwise convolution and pooling tiles (``OPK`` of ``MLD_OPK_DW`` or
``MLD_OPK_POOL``) arrive on the same issue handshake as array tiles. mld_feed
steers them to the window unit (mld_feed_win), so the pass sequencer never
sees them and no weight row, array row or check row is sent for them. The
window unit takes the next window tile as soon as its generator has produced
the last beat of the previous one.

The generator (mld_feed_win_gen) captures the tile record and the job
geometry of its tag from ``cmd_ccfg``, forms the per-tile address steps in
three cycles and then waits until ``cmd_a_slices[{TAG, ABUF}]`` is at least
one. It walks the tile's output rows, pixels and taps and produces one beat
per cycle. Every coordinate and address moves by one add per beat, from
steps that are multiplied out once per tile. A tap inside the input is read
through the activation port, and a padded tap is not read at all.

The band of a window tile holds only the tile's own channel group, so you
must point ``ABASE`` at that group. Pixel ``(iy, ix)`` is read from
``ABASE + ((iy - IYLO)*W + ix) * 32 * esize(A)`` and ``ASTR`` is not used.
An 8-bit pixel row is 32 bytes, so address bit 5 selects the half of the
returned word.

Each output row is sent in this order, every pixel as ``KH*KW`` taps in
ascending ``t``:

.. list-table::
   :header-rows: 1

   * - Pixels
     - ``feed_win_kind``
     - Sent for
     - Lane value
   * - ``OW`` data pixels
     - ``MLD_WK_DATA``
     - every window tile
     - the input element, widened
   * - window-sum pixel
     - ``MLD_WK_WSUM``
     - depthwise with ``CHKEN``
     - ``S(c, t)`` from mld_cse
   * - absolute-sum pixel
     - ``MLD_WK_WABS``
     - depthwise with ``CHKEN``, FP formats
     - ``A(c, t)`` from mld_cse
   * - ones pixel
     - ``MLD_WK_ONES``
     - depthwise with ``CHKEN``
     - one (FP ``sig`` of 2^23 with ``exp`` 153, INT 1)

Lane ``j`` carries element ``(N0 mod 32) + j`` of the pixel row. A data lane
is widened from the narrow operand as the wide weight format prescribes. The
skip bit is set on a lane whose channel is outside the tile (``j >= NCOLS``,
or ``(N0 mod 32) + j >= CLAST`` in the last channel group) and, in data
pixels, on every lane of a padded tap.

Array rows have priority on the activation port, and a window request is
sent only in a cycle without one. A 16-entry owner queue records the reader
of every accepted request and returns each response to it, so window and
array tiles can overlap in the feed. While an array tile reads its rows, the
window stream gets only the cycles that the array leaves free. The window
unit keeps up to eight reads
outstanding or queued. The stream leaves through two register stages, and a
window-sum or absolute-sum beat waits in the first stage until mld_cse
asserts ``cse_win_ready`` for its tap.

A poisoned 32-bit word that holds a used element of a window read is
reported on ``feed_poison_valid`` like an activation read.

The stream register also carries ``feed_win_par[DCOLS]``, the even parity of
each lane's ``MLD_WOP_W``-bit operand, formed from the operand before it
enters the register. mld_vpu forms it again from the operand it takes
(doc/conv.rst).

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``cmd_ccfg``
     - ``2*MLD_CCFG_W``
     - job geometry per tag, input
   * - ``feed_win_valid``, ``vpu_win_ready``
     - 1, 1
     - stream handshake
   * - ``feed_win_slot``, ``_kind``, ``_tap``
     - 2, 2, 4
     - tile slot, pixel kind, tap
   * - ``feed_win_plast``, ``_rlast``, ``_tlast``
     - 1 each
     - last tap of the pixel, of the output row, of the tile
   * - ``feed_win_data``
     - ``DCOLS*MLD_WOP_W``
     - one wide operand per lane
   * - ``feed_cse_win_valid``, ``feed_cse_win_data``
     - 1, ``DCOLS*MLD_OP_W``
     - data beat of a depthwise tile with checks, narrow operands
   * - ``feed_cse_win_tap``, ``_phase``
     - 4, 2
     - tap and ``ox mod 4`` of the beat
   * - ``feed_cse_win_fresh``, ``_last``, ``_int``
     - 1 each
     - ``ox < 4``, last data beat of the output row, INT8 tile
   * - ``feed_cse_win_rtap``, ``_rabs``
     - 4, 1
     - tap and sum (plain or absolute) that the stream reads
   * - ``cse_win_ready``
     - 1
     - mld_cse takes a data beat of a tile with checks, or the sum selected by ``feed_cse_win_rtap`` and ``_rabs`` is on ``cse_win_sum``
   * - ``cse_win_sum``
     - ``DCOLS*MLD_WOP_W``
     - the selected sum per lane, as wide operands

Window sums
-----------

mld_cse (mld_cse_win) takes every data beat of a depthwise tile with check
rows as it enters the stream register. For every lane it keeps four partial
sums per tap for ``S`` and four for ``A``, indexed by ``t`` and
``ox mod 4``. A term is the element converted to FP32, exactly in every
input format. An INT8 term is the element itself, and INT8 sums are added as
16-bit integers, which is exact because a window sum of at most 256 pixels
is at most 2^15 in magnitude, and only -2^15 reaches that bound. A skipped lane adds no term. The first four
pixels of a row start their partial sums from +0.

The partial sums of all lanes are kept in one register file with one read
and one write port, and each lane has one FP32 adder of three cycles. The
adder rounds to nearest even for ``S`` and toward +infinity for ``A`` on
``|x|``, chosen for each add. An FP beat takes the adder in two successive
cycles, one for ``S`` and one for ``A``, so mld_cse takes FP beats at most
every second cycle and holds ``cse_win_ready`` low in the cycle after one.
mld_vpu takes FP taps every third cycle, so this limit costs nothing in a
full engine. INT8 beats are taken in every cycle. A partial sum is updated
again at most every fourth beat, which is after its previous write, also for
1x1 kernels.

After the last data beat of a row the sums are combined, the plain sums of
every tap first and then the absolute sums of every tap. For each, the four partial sums are read
in four cycles and added as ``(S0 + S1) + (S2 + S3)`` (a partial sum that no
pixel of the row reached counts as +0), and the final sum is written over
``S0``. A tap takes four cycles, and the adds of successive taps fall on
different cycles of the one adder. The combine starts six cycles (three for
INT8) after the last data beat, when no write is in flight, and its last
final sum is written seven cycles after its last read.

``cse_win_ready`` is high when the sum selected by ``feed_cse_win_rtap`` and
``feed_cse_win_rabs`` is on ``cse_win_sum``. Each lane holds that sum in a
register. While the sums are combined, a final sum is taken into the
register as it is written, if the stream waits for it, so the stream reads
the sums in the order in which they are formed (tap by tap, plain sums
before absolute sums). A sum that the stream reaches only after it was
written is read from the store once the combine is over. The store then
reads the next tap ahead, so the stream takes one sum per cycle. The first
data beat of the next row is taken once the sum of tap 0 is on hand, and it
opens the next row. The stream reads every sum of a row before that beat, so
the sums are never read out while the next row accumulates. An INT8 sum is returned as a 16-bit signed integer, and
an FP sum is widened from FP32.

``cse_win_ready`` also gates every data beat of a tile with check rows, in
the stream register stage of mld_feed_win, as it gates the window sum
pixels. Data beats of other tiles and the ones pixels do not wait for it.

Each row of a depthwise tile with check rows waits for the combine.
``feed_win`` measures the wait in two ways. With the ports at full rate the
stream carries one tap per cycle within a row (one FP tap every second cycle
on a tile with check rows), and the wait is the number of cycles in which a
window sum pixel waits for ``cse_win_ready``. In a paced run, FP taps are
taken every third cycle as mld_vpu takes them, and the row tail is the
number of cycles from the last data beat of a row to its last beat, which
includes the window sum and ones pixels. The figures are from the reduced
build on commit ``6cf904c``, and the older ones from the same bench on the
window sums in flops (commit ``80c3c83``), where each lane read four partial
sums a cycle.

.. list-table::
   :header-rows: 1

   * - Kernel
     - Format
     - Wait at full rate (cycles)
     - Wait before (cycles)
     - Paced row tail (cycles)
     - Paced row tail before (cycles)
   * - 1x1
     - INT8
     - 14
     - 14
     - 17
     - 17
   * - 2x2
     - INT8
     - 23
     - 14
     - 32
     - 23
   * - 3x3
     - INT8
     - 38
     - 24
     - 57
     - 43
   * - 1x1
     - FP
     - 20
     - 14
     - 27
     - 24
   * - 3x1
     - FP
     - 32
     - 18
     - 48
     - 45
   * - 3x3
     - FP
     - 68
     - 24
     - 113 to 114
     - 104 to 105

An FP 3x3 row takes about ``27 * OW`` cycles for its data taps in a full
engine, so the 9 more cycles of its tail add about 2% to a row of 16 pixels.
An INT8 3x3 row takes about ``9 * OW`` cycles, and its 14 more cycles add
about 7% to a row of 16 pixels and about 2% to a row of 64 pixels. Pooling
tiles and depthwise tiles without check rows do not wait.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Result
   * - ``feed_win``
     - 21 window tiles (3x3 stride 1 and 2 with padding, 2x2 stride 2, dilation 2, 1x1 and 3x1 kernels, channel counts 30, 34 and 38 at full and reduced lane counts, INT8, BF16, E4M3 and E5M2, NaN and infinity, late bands, poisoned words, rows of one to three pixels that are shorter than the combine and whose row ends follow each other, and 1x1 rows of 13 pixels, where a partial sum recurs every fourth beat) with four INT8 GEMM tiles sharing the activation port, every beat and window poison report against the Python model and the count of array data rows, in the reduced and full-size builds, with random and full-rate ports and the bound assertions, and a run that forces an array poison report for another slot beside every window poison report, in which every report that leaves mld_feed must match a model of the merge rules above in slot, address and cycle. The full-rate run must take INT8 window sum beats in every cycle without a wait and FP beats every second cycle at the closest, and it and a fourth, paced run print the waits of the table above
     - pass on commit ``0b259ea`` (collide run: 43 array reports injected and 43 sent on both builds)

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
     - the reduced build against the Python model (``dv/feed/feed_model.py``) with the bound assertions: ten GEMM tiles (INT8, E4M3, E5M2, BF16 and mixed, edge sizes, two-block stripes, checks off, NaN and infinity, poison), eight convolution tiles, and six throughput sets
     - pass
   * - ``feed_full``
     - the full-size build in the same way: three GEMM tiles, two convolution tiles and six throughput sets
     - pass
   * - ``feed_fadd``
     - 20,000 FP32 additions in both rounding modes against softfloat
     - pass

Both benches compare every weight row, every array row with its tag, buffer
select and skew, every check row, the weight sums and the poison reports with
the model, which derives them from the tile fields and the geometry alone.
Data rows and check rows are each compared in order, because check rows can
be issued among the next pass's data rows. The convolution tiles cover input
widths of 9 to 38, output widths of 9 to 38, 1x1, 3x3 and 5x5 kernels,
strides 1 and 2, dilation 2, asymmetric padding at the top, bottom, left and
right edges, and channel counts of 8, 12, 16, 20, 33, 40, 64 and 70. The bench
stops with a failure when no row, weight row or tile moves for 5,000 cycles.

The throughput sets issue two equal tiles with all slices present, the ports
and credits at full rate and a read latency of four cycles. The table gives
the issue cycles per pass, from the first row to the last, averaged over the
16 passes. The column before gives the row unit and weight loader as they
were before the check stage and the weight prefetch were added.

.. list-table::
   :header-rows: 1

   * - Build
     - Tile
     - Check rows
     - Before
     - Now
   * - reduced
     - INT8, 64 rows, K of 64
     - off, on
     - 64.9, 67.9
     - 64.9, 68.0
   * - reduced
     - E4M3, 64 rows, K of 64
     - off, on
     - 64.9, 82.9
     - 64.9, 79.5
   * - reduced
     - INT8, 8 rows, K of 64
     - off, on
     - 21.7, 23.5
     - 16.6, 16.8
   * - full
     - INT8, 256 rows, K of 256
     - off, on
     - 256.9, 259.9
     - 256.9, 260.0
   * - full
     - E4M3, 256 rows, K of 256
     - off, on
     - 256.9, 274.9
     - 256.9, 271.5
   * - full
     - INT8, 32 rows, K of 256
     - off, on
     - 53.1, 55.2
     - 37.4, 38.9

An INT8 pass costs its four check rows, which for an even row count include
the slot that the accumulator bank rule would leave idle. An FP pass also
leaves nine cycles idle after its data rows, because mld_cse takes no FP term
while it combines the pass's column sums. A short
pass is still limited by the weight loader, which holds the rows of only one
prefetched pass, so the next pass's reads and its trip through mld_cse start
only when that pass begins to load.
