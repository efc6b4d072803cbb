Checker
=======

mld_chk checks every tile that leaves mld_acc against its checksum rows and
columns and sends one verdict per tile to mld_rcv. It reads the finished rows
of the last pass on ``acc_fin_*`` with all physical lanes, the tile record and
role map captured per slot on the issue handshake (``rcv_iss_valid &
feed_iss_ready``), and the per-tile weight sums of mld_cse captured per slot
on ``cse_wsum_valid``. It never stalls.

Tile plan
---------

When a GEMM or convolution tile is issued, the checker stores its format, ``CHKEN``, ``DUMP``,
``MROWS``, ``KLEN``, ``NCOLS`` and role map, and derives a plan for every
physical column in the next cycle:

* Data columns take logical columns 0, 1, 2 and so on in physical order.
* The checksum column compares with weight sum ``DCOLS`` and the magnitude
  and mirror columns with weight sum ``DCOLS + 1``.
* A witness keeps the logical column it had in the map before the shift. Its
  rank ``r`` among the columns that are not off gives it, with
  ``W = min(DCOLS, active - 2)``: data column ``r`` when ``r < W``, the
  checksum column when ``r = W``, and the magnitude column above.
* An off column is masked from every check.

Depthwise and pooling tiles (``OPK`` of ``MLD_OPK_DW`` or ``MLD_OPK_POOL``)
run in the mld_vpu lanes only. The checker stores nothing for them, takes no
rows and sends no verdict, so their slots never hold back another tile. The
bound assertion ``window_no_rows`` fails if a finished row arrives for a slot
that holds a window tile.

The checksum and magnitude roles must sit in the wide physical columns
``DCOLS - 1`` to ``DCOLS + 2``. The tile ends with row ``MROWS + 5`` (FP) or
``MROWS + 3`` (INT), or with row ``MROWS - 1`` when ``CHKEN`` is 0, whatever
the order of the check rows.

Checks
------

Row checks compare, on every data, digit and weight check row, the sum of the
data lanes with the checksum lane. FP row sums add logical column ``j`` into
partial sum ``j mod 4`` and finish with ``(S0 + S1) + (S2 + S3)``. The
magnitude row and the magnitude weight check row get no row check, because
the checksum lane does not hold the sum of their data lanes.

Column checks run on every column that is not off:

.. list-table::
   :header-rows: 1

   * - Column
     - Checks
   * - data, checksum, witness of either
     - sum of the data rows against the recombined digit rows, and both weight checks
   * - magnitude, mirror, witness of the magnitude column
     - corner check (FP only), and both weight checks

The weight checks compare the weight check row with ``cse_wsum`` and the
magnitude weight check row with ``cse_wabs`` of the column's logical column.
A column fails if either check fails.

A witness is checked even when its logical column is not one of the tile's
``NCOLS`` columns, which happens in a tile narrower than ``DCOLS``. Its
weights and weight sums are then zero, so the witness passes only if it
computes zeros. mld_rcv never runs a witness on a narrowed map. A diagnosis
that would narrow the map repeats the failed run on its own map with no
witness, and the suspect columns are judged on their role checks.

Column sums add data row ``i`` into partial sum ``i mod 4``. The digits
recombine as ``256 * r1 + r0`` modulo 2^32 for INT and as ``(r0 + r1) + r2``
with round to nearest even for FP. The magnitude used by an FP check is the
row's magnitude lane for a row check, the column's magnitude row value for a
column check, and ``cse_wabs`` of the column's logical column for both
weight checks.

The corner check compares the sum ``S`` of the magnitude column's data rows
with its magnitude row value ``V``. It is one-sided: it passes when
``S <= V`` and otherwise uses the FP bound below with ``V`` as the magnitude.
That is enough tolerance, because the magnitude row activations are rounded
up, so the exact corner ``Vc`` is at least the exact column sum ``T``. The
array computes ``V >= Vc (1 - (K + P) u)``, and ``S`` carries at most
``K + P + ceil(M_t / 4) + 2`` roundings above ``T``. Hence
``S - V <= (2 (K + P) + ceil(M_t / 4) + 2) u Vc`` plus the subnormal terms,
which ``kappa`` and ``n`` cover with the factor ``b + (b >> 4) + 1``.

INT checks are exact equality modulo 2^32. Every INT column also keeps a
sign-extended 40-bit sum of its data rows, which cannot wrap for K up to
4,608. When a row check fails and no role column fails a check modulo 2^32,
a role column whose 40-bit sum differs from ``256 * r1 + r0`` in 40 bits is
located. This catches faults that cancel modulo 2^32, for example bit 31
stuck at 0 in a column holding ``[-1, -1, 3]``.

FP threshold
------------

An FP check passes when ``|x - y| <= kappa * 2^-24 * mag + n * 2^-149``. The
checker computes, for every FP tile, with ``P = ceil(K / ROWS)`` passes and
``D = max(M_t, 32)``, where ``M_t`` is the tile's row count (``MROWS``):

``b = 4 (K + P) + 2 ceil(D / 4) + 8``, ``kappa = b + (b >> 4) + 1``,
``n = b + ceil(K (D + 3) / 2)``

Note that ``P`` counts the passes of the build, so a reduced build gets a
larger ``kappa`` than the full build for the same K. The second term of ``n``
covers the MACs that round in the subnormal range. It is one 13 by 9 bit
product per tile. The factors are registered on the issue handshake, the
product one cycle later and ``n`` one cycle after that. A tile's first
finished row must therefore arrive on ``acc_fin_valid`` at least two cycles
after its issue, which the bound assertion ``plan_ready`` checks. In the
engine the array alone takes far longer. ``chk_kappa`` and ``chk_nterm``
hold the values of the last FP tile that was checked (``n`` needs 21 bits).

The comparison uses integers, not FP arithmetic. Each operand is an integer
significand times a power of two. The difference is formed exactly as a 66-bit
integer when the exponents of ``x`` and ``y`` differ by at most 40. Otherwise
the smaller operand is replaced by a bound of 2^23 units of 2^-40 of the
larger one. The bound is formed exactly as ``kappa * sig(mag)`` plus
``n`` shifted to a common exponent, except that ``n`` is dropped when the main
term is more than 2^24 times coarser. Because ``n`` never exceeds 64 times
``kappa``, the dropped part is then below 2^-40 of the bound. The two are then compared after shifting
one of them by the exponent difference (up to 132 bits). Both shortcuts move
the result only toward failure and only when the difference is within a
relative 2^-30 of the bound, so a pass is always a true pass. The
comparator has five pipeline stages. The two terms of the bound are aligned
in the second stage and added over the second and third, with the carry of
the low 33 bits registered between them.

A check whose inputs contain a NaN or an infinity is not evaluable. The bound
itself cannot overflow, because ``kappa * 2^-24`` is below one. When a
non-finite value is still a failure of its column is given once, in the
Numerics page, section Exceptions, and the checker follows it exactly.

Each lane applies that rule with two sticky flags per tile. As a row arrives
on ``acc_fin_valid``, the checker compares the exponent field of its magnitude
column value with 254 and registers the result beside the row for every
lane. A lane sets its first flag for a non-finite value on a data, digit or
magnitude row whose magnitude column value passed, and its second flag for
one on either weight check row whose magnitude column value passed. At the
tile end the lane keeps the first flag only if its own magnitude row value is
finite and below 2^127, and the second only if ``cse_wabs`` of its logical
column is as well. The verdict counts the result for FP tiles with
``cse_nonfinite`` 0.

Verdict
-------

.. list-table::
   :header-rows: 1

   * - Class
     - Condition
   * - pass
     - every check evaluable and within its bound
   * - data exception
     - some check not evaluable, every evaluable check passes
   * - located
     - one or two role columns fail a column or weight check, hold a double-bit error from mld_acc, or fail the non-finite or 40-bit rule
   * - unlocated
     - a row check fails with no role column failing, or more than two role columns fail

Observer columns (mirror, witness) never change the class. Their results go
out on ``chk_vrd_obs_fail`` (a check failed, a double-bit error, the
non-finite rule, or the 40-bit sums differ) and ``chk_vrd_obs_eval`` (the
observer's checks were all evaluable, or it failed). ``chk_vrd_first_row``
is the row number of the first failing row check, or 0x1FF.
``chk_vrd_exc_count`` counts the checks that were not evaluable: row checks,
and the column and weight checks of role columns. It saturates at 0xFFFF.

When ``CHKEN`` is 0, the verdict is pass with no checks made. All masks and
counts are zero and the first row is 0x1FF.

The verdict leaves ``DCOLS + 16`` cycles after the tile's last row on
``acc_fin_valid``, which is 48 cycles at full size and 24 at the reduced
size.

Tile end
--------

Each lane (mld_chk_lane) keeps only its per-row state: the four partial sums
with their adder, the 40-bit INT sum, the check row values and the sticky
flags. At the last row of a checked tile it copies them, together with the
weight sums of its logical column, into one of two snapshot banks of 427
bits. Checked tiles take the banks in turn, and a tile with ``CHKEN`` 0 takes
no snapshot. The next tile can start in the lane at once.

The column checks of a tile run in one shared tile-end unit per bank
(mld_chk_tend), which holds the five adders (pair low, pair high, digit pair,
column, recombination) and the three comparators (weight check, magnitude
weight check, column or corner check) that every lane used to hold. The walk
(mld_chk_walk) reads one physical column per cycle, from column 0 upward,
starting one cycle after the snapshot. Each column goes through the same adds
in the same order as before, so every result is bit-exact with a per-lane
check. The unit writes the eight result bits of each column into the bank's
result vector, and sends the recombined digits and the magnitude row value of
a dumped tile to the dump. The row check results are delayed by
``WALK_LAT - ROW_LAT`` cycles (20 at full size, 8 at the reduced size) to meet
the last column, and the verdict is formed in the next cycle from the vector
of the tile's bank.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycles after the tile's last row on ``acc_fin_valid``
   * - snapshot taken
     - 1
   * - result of physical column ``c``
     - ``c + 12``
   * - verdict on ``chk_vrd_valid``
     - ``DCOLS + 16``
   * - first dump word on ``chk_dump_valid``
     - ``DCOLS + 17``

The banks are flops rather than RAM macros, because every lane writes its
bank in the same cycle (doc/implementation.rst, Snapshot banks of the
checker).

A bank is read for ``PCOLS`` cycles, so two checked tiles with one checked
tile between them must end at least ``PCOLS`` cycles apart. Consecutive
checked tiles may end at any distance, which happens when a short tile
follows one that was held back. In the engine the pass rules of the array
(doc/pea.rst) keep every other tile end far enough apart. The first weight
row of a pass waits for the last row of the pass two earlier, its first row
enters at least ``ROWS`` cycles after that, and a checked tile has at least
one data row and four check rows. The ends are therefore at least
``ROWS + 5`` cycles apart, 37 at full size and 13 at the reduced size, against
``PCOLS`` of 35 and 11. The rate is also enough for the shortest tile at full
rate, one pass of ``ROWS`` data rows and its check rows, because one bank
serves every other tile.

The bound assertions check the walk:

.. list-table::
   :header-rows: 1

   * - Assertion
     - Fails when
   * - ``walk_not_cut``
     - a checked tile ends while its bank still has columns to read (the last column may be read in the cycle of the next snapshot)
   * - ``select_one_hot``, ``select_column``
     - the walk select is not one-hot or does not match the column number
   * - ``one_bank``
     - one tile end loads both snapshot banks of a lane
   * - ``columns_aligned``
     - a walk ends without the tile's last row check in the next cycle
   * - ``verdict_bank_walked``
     - a checked verdict is formed from a bank whose walk did not end in the cycle before

Checksum dump
-------------

For a tile with ``DUMP`` and ``CHKEN`` set, the checker sends words on
``chk_dump_*`` starting ``DCOLS + 17`` cycles after the tile's last row (49
at full size), one per cycle,
with ``M = MROWS`` and ``N = NCOLS``:

.. list-table::
   :header-rows: 1

   * - Index
     - Word
   * - ``i`` (0 to M-1)
     - checksum column at data row ``i``
   * - ``M + i``
     - magnitude column at data row ``i``
   * - ``2M + j`` (0 to N-1)
     - recombined checksum row at logical column ``j``
   * - ``2M + N``
     - recombined checksum row at the checksum column (the corner)
   * - ``2M + N + 1 + j``
     - magnitude row at logical column ``j`` (0 for INT)
   * - ``2M + 2N + 1``
     - magnitude row at the checksum column (0 for INT)
   * - ``2M + 2N + 2``
     - magnitude row at the magnitude column (0 for INT)

For ``[[1, 2], [3, 4]] x [[5, 6], [7, 8]]`` words 0 to 6 are 41, 93, 41, 93,
62, 72 and 134. The dump takes ``2M + 2N + 3`` cycles.

The row words sit in single-port RAMs (two ``mld_ram_sp`` of 256 x 32), so
the next dumped tile must not deliver its data rows before the dump has
finished. A tile of one or two passes delivers its rows sooner than that.
The checker therefore raises ``chk_dump_busy`` on the issue handshake of a
tile with ``DUMP`` and ``CHKEN`` set and lowers it in the cycle the last word
of that tile's dump leaves, and mld_rcv issues no other dumped tile while it
is high. The bound assertions ``dump_spaced``, ``dump_ram_free`` and
``dump_not_restarted`` check the spacing.

The per-column words (recombined checksum row and magnitude row at each
logical column) are captured as the walk checks each column. From 16 columns
up they are kept in single-port RAMs as well (three ``mld_ram_sp`` of 64
words, 21, 21 and 25 bits wide, one 64-bit word per logical column), which
the walk writes and the dump reads. The same spacing keeps the two apart,
and the bound assertion ``dump_column_free`` checks it. Below 16 columns the
words stay in flops. The corner word and the magnitude row at the checksum
and magnitude columns are always kept in flops.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``rcv_iss_slot``, ``rcv_iss_tile``, ``rcv_iss_role``
     - 2, 194, ``PCOLS*3``
     - issued tile, captured on the issue handshake
   * - ``acc_fin_valid``, ``acc_fin_tag``, ``acc_fin_data``, ``acc_fin_dbe``
     - 1, 17, ``PCOLS*32``, ``PCOLS``
     - finished rows
   * - ``cse_wsum_valid``, ``cse_wsum_slot``, ``cse_wsum``, ``cse_wabs``, ``cse_nonfinite``
     - 1, 2, ``(DCOLS+2)*32`` twice, 1
     - per-tile weight sums, before the tile's first check row
   * - ``chk_vrd_valid``, ``chk_vrd_slot``, ``chk_vrd_class``
     - 1, 2, 2
     - verdict
   * - ``chk_vrd_role_fail``, ``chk_vrd_obs_fail``, ``chk_vrd_obs_eval``
     - ``PCOLS`` each
     - failing role columns and observer results
   * - ``chk_vrd_first_row``, ``chk_vrd_exc_count``
     - 9, 16
     - first failing row and count of checks not evaluable
   * - ``chk_kappa``, ``chk_nterm``
     - 32 each
     - kappa and n of the last FP tile checked
   * - ``chk_dump_valid``, ``chk_dump_slot``, ``chk_dump_index``, ``chk_dump_data``
     - 1, 2, 10, 32
     - checksum dump
   * - ``chk_dump_busy``
     - 1
     - a dumped tile is between its issue and the last word of its dump

Verification
------------

``make test-chk_unit`` (DCOLS 8) and ``make test-chk_full`` (DCOLS 32) drive
finished rows straight into the checker. ``dv/chk/mld_chk_gen.py`` builds each
tile as the array would compute it (ascending-k fused multiply-adds per pass,
pass adds, check rows and weight sums from softfloat), injects the fault, and
derives the verdict with its own implementation of the rules above, using
exact rationals for the FP bound. The testbench compares every verdict field,
the verdict latency, kappa and n, and every dump word, and checks that
``chk_dump_busy`` is high for every dump word but the last. Tiles of one
group follow each other at once, except that the generator waits where a
checked tile would end less than ``PCOLS`` cycles after the checked tile
before the previous one. With seed 1, which both targets use, it waits before
9 of the 42 checked tiles at full size and never at the reduced size.

.. list-table::
   :header-rows: 1

   * - Tile
     - Expected class
   * - INT, FP in (-1, 1) and FP in (-100, 100), back to back
     - pass
   * - INT with one, three and a cancelling pair of wrong values
     - located, unlocated, unlocated
   * - INT ``[-1, -1, 3]`` with bit 31 stuck at 0
     - located by the 40-bit sums
   * - INT with a double-bit error from mld_acc
     - located
   * - disabled column with garbage, failing witness, FP narrowed map
     - pass (witness in ``chk_vrd_obs_fail``)
   * - FP NaN in A, infinity in B, overflowed magnitude
     - data exception
   * - FP infinity from a fault, inflated magnitude column, one wrong value
     - located
   * - FP infinity from a fault on the weight check row, all magnitudes good
     - located
   * - FP weight check rows overflowed by a column of ``2^126`` weights (infinite row magnitude, corner finite), infinity on the weight check row beside a ``cse_wabs`` of ``2^127``, NaN in a column whose magnitude row value is ``2^127``, infinity from a fault with ``cse_nonfinite`` set
     - data exception
   * - FP infinity from a fault in a row whose magnitude column value is ``2^127``, and in one whose value has overflowed
     - data exception
   * - FP NaN from a fault, all magnitudes good
     - located
   * - FP infinity from a fault on an overflowed weight check row, and on the magnitude weight check row beside a ``cse_wabs`` of ``2^127``
     - data exception
   * - FP infinity in the mirror column, all magnitudes good
     - pass (mirror in ``chk_vrd_obs_fail``)
   * - INT and FP with a wrong magnitude weight check row value in one column
     - located
   * - FP weight sum just inside and just outside the bound
     - pass, located
   * - FP products in the subnormal range
     - pass
   * - FP products that round to zero (every ``a = 2^-21``, every ``b = 13 * 2^-133``, M_t = K = 32)
     - pass, and the generator asserts that ``n = b`` would give unlocated
   * - ``CHKEN`` 0 with a wrong value
     - pass
   * - FP weight sum of the magnitude column just inside and just outside its bound
     - pass, located
   * - INT 2x2 and FP tiles with ``DUMP``, FP narrowed map with ``DUMP``
     - pass, dump words compared
   * - FP and INT tiles around a depthwise and a pooling tile
     - pass and located, no verdict for the window tiles

Timing
------

``make synth-chk_lane`` and ``make synth-chk_shell`` synthesize one column
check lane and the checker shell (lanes left as black boxes, the two walks
and their tile-end units inside) at full size. ``make syn-chk_lane`` runs the
lane through the unit flow with zero port delays, and
``make syn-unit SYN_TOP=mld_chk_tend SYN_FILES=rtl/chk/chk_lane.f`` does the
same for one tile-end unit. The measured figures are in
``doc/implementation.rst``.

The lane adds each row from registers. The row value and the partial sum it
adds to are registered on the way in, and the 40-bit INT sum also adds the
registered value. The update of row ``i - 4`` lands in the cycle that row
``i`` arrives. The last data row of a tile is still at the adder output when
the tile's last check row arrives, so the snapshot takes that partial sum from
the adder output. The snapshot enable of each bank is loaded one cycle ahead
from its bit of ``lane_take_next`` into four registers marked keep, each
driving about 107 flops. The bound assertion ``take_copies`` checks that the
four copies of a bank agree.

The walk selects a lane with a one-hot register and an AND-OR tree over the
35 snapshots, and registers the selected column at the input of the tile-end
unit, so the tree has a whole cycle. The synthesis script keeps a flop whose net carries the keep
attribute, because Yosys would otherwise merge the copies.
