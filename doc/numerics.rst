Numerics
========

This page fixes every rounding the engine performs, so that the reference
model reproduces FP results bit for bit, and derives the FP check threshold.
Throughout, ``u = 2^-24`` is the unit roundoff of FP32 with round to nearest
even, and ``P = ceil(K/ROWS)`` is the number of passes of a tile (``ROWS`` is
32 in the full build and 8 in the reduced one).

Products and accumulation
-------------------------

Every product is exact. Each multiply-accumulate rounds once to FP32 with
round to nearest even, exactly as softfloat ``f32_mulAdd`` on the widened
inputs: subnormal inputs and subnormal results are kept, and a NaN result is
the canonical ``0x7FC00000``. Inside a pass the products of one column are
added in ascending k, starting from +0. A masked element adds no term. Across
passes mld_acc adds each pass result into the running sum in ascending pass
order with one FP32 add (round to nearest even). INT8 products are exact and
INT32 sums wrap modulo 2^32.

Interleaved sums
----------------

Every FP running sum in mld_cse and mld_chk is kept as four partial sums
``S0`` to ``S3``. Element ``i`` of the sequence (row index for column sums,
k for per-tile weight sums, logical column for the checksum and magnitude
weights) is added to ``S(i mod 4)`` in ascending ``i``, each partial sum
starting from +0. The result is ``(S0 + S1) + (S2 + S3)``. Plain sums round
to nearest even. Magnitude sums (sums of absolute values) round toward
+infinity at every add, so they never fall below the true sum.

Check rows
----------

For INT8 the column sum ``s`` of the valid A rows of one k is exact and fits
``[-32768, 32512]``. It is sent as two signed digits: digit 0 is the low byte
``lo`` read as a signed value and digit 1 is ``(s - lo) / 256``. mld_chk
recombines ``256 * r1 + r0`` modulo 2^32.

For FP the column sum ``s`` is an FP32 value. Digit 0 is ``s`` truncated to
its 8 most significant significand bits, counted from the leading one (also
for a subnormal ``s``), digit 1 is ``s - d0`` truncated the same way, and
digit 2 is ``s - d0 - d1``. All three are exact and fit the
narrow operand. mld_chk recombines ``(r0 + r1) + r2`` with round to nearest
even. The magnitude row is the magnitude column sum rounded up (toward
+infinity) to an 8-bit significand.

The checksum weight ``r_k`` is the interleaved sum of the valid weights of
row k, and the magnitude weight is the interleaved magnitude sum of their
absolute values. In INT mode both are exact. The weight check row has every
activation equal to one and every weight as loaded. The magnitude weight
check row has the same activations and sets the magnitude row bit, so every
PE multiplies by the absolute value of its weight.

Check rows follow the data rows of every pass in this order: digit 0,
digit 1, digit 2 (FP only), magnitude (FP only), weight check and magnitude
weight check.

mld_acc adds both weight check rows over the passes of a tile like every
other row, and mld_chk compares them once per tile. The magnitude weight
check row is needed because a stuck magnitude or exponent bit of one weight
register changes the weight by a signed amount whose sign follows the sign of
the weight loaded in each pass. On the weight check row the errors of two
passes can therefore cancel. On the magnitude weight check row every error of
such a bit has the sign of the stuck value, and a stuck sign bit leaves the
magnitude row unchanged but gives errors of one sign on the weight check row.
No single stuck bit of a weight can therefore cancel across passes. The
magnitude row reuses the per-tile weight sums of mld_cse and the per-tile
comparison of mld_chk, whereas a comparison per pass would need a weight sum
for every pass from mld_cse and a queue of them in mld_chk. With an
even ``M_t`` the row mostly takes the cycle that the accumulator bank rule
leaves idle after the last check row. In the throughput sets of the feed
page (``make test-feed_unit`` and ``make test-feed_full``) it adds at most
0.3 cycles per pass.

Checks
------

mld_chk makes these checks on every tile with check rows:

.. list-table::
   :header-rows: 1

   * - Check
     - Compares
     - Magnitude
   * - row check (data, digit and weight check rows)
     - interleaved sum of the data-role columns with the checksum-role column
     - the row's value in the magnitude column
   * - column check (every enabled column except the magnitude column)
     - interleaved sum of the data rows with ``(r0 + r1) + r2``
     - the column's value in the magnitude row
   * - corner check (magnitude column, its mirror and its witness)
     - upward interleaved sum of the column's data rows with its magnitude row value
     - the magnitude row value
   * - weight check (every enabled column)
     - the weight check row value with the mld_cse weight sum of its logical column
     - the mld_cse weight magnitude sum
   * - magnitude weight check (every enabled column)
     - the magnitude weight check row value with the mld_cse weight magnitude sum of its logical column
     - the mld_cse weight magnitude sum

The corner check is one-sided. It fails only when the column sum exceeds
the corner value by more than the threshold, because the corner's exact value
is never below the exact column sum. In INT mode every check is exact. Row
and weight checks compare modulo 2^32. Column checks compare the sum of the
sign-extended data rows with ``256 * r1 + r0`` in 40-bit signed arithmetic,
so two stuck sign bits in one column cannot cancel. Both sides stay below
2^39 in magnitude for K up to 4,608 and M_t up to 256, so the 40-bit sums
never wrap. INT mode has no magnitude row and no corner check.

FP threshold
------------

A check compares two values ``x`` and ``y`` that are computed from the same
exact sum by different sequences of roundings. A check passes when

``|x - y| <= kappa * 2^-24 * mag + n * 2^-149``

where ``mag`` is the magnitude given in the table above. The difference is
evaluated exactly, without rounding, and compared in a wider format.

With ``D = max(M_t, 32)`` the base count is below. ``M_t`` here is the
tile's row count (``MROWS``).

``b = 4 * (K + P) + 2 * ceil(D/4) + 8``

and the engine uses

``kappa = b + (b >> 4) + 1``

``n = b + ceil(K * (D + 3) / 2)``

Both are computed once per tile from K and M_t. The product ``K * (D + 3)``
is at most 13 by 9 bits and can be formed over several cycles.

Derivation of kappa
~~~~~~~~~~~~~~~~~~~

In the normal range a rounding to nearest changes its result ``p`` by at
most ``u * |p|`` (0.5 ulp). An upward rounding changes it by at most
``2u * |p|``. Every partial result of both sequences is a partial sum of
terms whose absolute values add up to at most ``mag``, so each rounding
contributes at most ``u * mag`` (twice that for an upward one). Rounding
errors that land on different rows add, but each row's partial results are
bounded by that row's share of ``mag``, so the total over all rows of one
column stays within the same count times ``u * mag``.

.. list-table::
   :header-rows: 1

   * - Sequence
     - Roundings
   * - one output element (K MACs, ``P - 1`` pass adds)
     - ``K + P``
   * - checksum column element (the same, on ``r_k``)
     - ``K + P``
   * - ``r_k`` or a column sum of A in mld_cse
     - ``ceil(W/4) + 2`` or ``ceil(M_t/4) + 2``
   * - row or column sum in mld_chk
     - ``ceil(W/4) + 2`` or ``ceil(M_t/4) + 2``
   * - digit results and their recombination
     - ``3 * (K + P) + 2``

The column check is the worst case. Its data side has ``K + P`` roundings per
element and ``ceil(M_t/4) + 2`` in the column sum. Its checksum side has
``ceil(M_t/4) + 2`` in the mld_cse column sums and ``3 * (K + P) + 2`` in the
digit rows and their recombination. The sum is
``4 * (K + P) + 2 * ceil(M_t/4) + 6``, which ``b`` bounds. The row check
needs ``2 * (K + P) + 2 * ceil(W/4) + 4``, the weight check
``K + P + ceil(K/4) + 2``, the magnitude weight check, with the upward
mld_cse sum counted twice, ``K + P + 2 * ceil(K/4) + 4``, and the corner
check, with its upward sums counted twice,
``2 * (K + P) + 2 * ceil(M_t/4) + 4``. All are below ``b``.

The margin of one sixteenth in kappa covers the second-order terms (every
count times ``u`` is far below 2^-4) and the rounding of the magnitude value
itself through the array. The magnitude row holds upward-rounded column sums
of ``|a|``, so its exact product with ``|b|`` is never below the true
magnitude, but the array adds it with round to nearest. Its computed value
can therefore fall short by ``(K + P) * u`` relative, which the margin covers
for every K up to 2^20.

Derivation of n
~~~~~~~~~~~~~~~

A rounding whose result lies in the subnormal range adds up to ``2^-150``
absolute error that the relative term does not bound. Additions never round
there, because a sum or difference that lands in the subnormal range is
exact. Every operand format is a multiple of 2^-133, so the mld_cse sums and
the checksum and magnitude weights are exact there as well. Only the fused
multiply-adds of the array round in the subnormal range, and each of them
can add ``2^-150``.

The column check has ``M_t * K`` such MACs on its data side and ``3 * K`` on
the digit rows, and the row check ``W * K`` and ``K``. In units of 2^-149
that is at most ``K * (D + 3) / 2``, and ``b`` is added on top for the
combining adds. The weight checks have none, because their activations are
one and each of their MACs is an exact add.

Note that ``n = b`` alone is not safe. With BF16 operands ``a = 2^-21`` and
``b = 13 * 2^-133`` in every element of a tile with M_t = 32 and K = 32, each
product is ``0.406 * 2^-149`` and every MAC of a data row rounds it away, so
every data output is zero. The digit rows multiply ``32 * 2^-21`` and return
``416 * 2^-149`` per column. The difference of 416 units exceeds ``n = b =
156`` and the fault-free tile is unlocated. The rule above gives
``n = 716`` and the tile passes.

Worked numbers
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ROWS
     - K
     - M_t
     - b
     - kappa
     - n
     - ``kappa * u * 100``
   * - 32
     - 64
     - 32
     - 288
     - 307
     - 1408
     - 1.83e-3
   * - 32
     - 256
     - 256
     - 1192
     - 1267
     - 34344
     - 7.55e-3
   * - 32
     - 4608
     - 256
     - 19144
     - 20341
     - 615880
     - 1.21e-1
   * - 8
     - 60
     - 60
     - 310
     - 330
     - 2200
     - 1.97e-3

The last column is the relative term for a magnitude of 100. The largest
``n`` term is below 2^-129, so it hides no fault that reaches the normal
range.

Exceptions
----------

A check whose inputs include a NaN or an infinity, or whose magnitude or
threshold overflows FP32, is not evaluable and counts as a data exception.

A non-finite value (NaN or infinity) in any row of a role column, data row
or check row, is a failure of that column, and so a located fault, only when
all of the following hold:

* ``cse_nonfinite`` is 0 for the tile, so mld_cse saw no NaN or infinity
  among the tile's valid operands.
* The row's magnitude column value is finite and below 2^127.
* The column's magnitude row value is finite and below 2^127.
* For a value on the weight check row or the magnitude weight check row, the
  weight magnitude sum of the column (``cse_wabs`` of its logical column) is
  also finite and below 2^127.

Otherwise the data can explain the value, and the checks it enters are not
evaluable and count as data exceptions. A fault that turns a finite result
into infinity in a row and column whose magnitudes are finite and below 2^127
is still located, where it would otherwise be released as a data exception.
Observer columns (mirror, witness) follow the same rule for their evidence.

The verdict is located when one or two role columns fail, unlocated when a
row check fails with no role column failing or more than two role columns
fail, a data exception when only unevaluable checks remain, and pass
otherwise. The first failing row reported is the lowest accumulator row
whose row check failed, or 511 when none did.

Reference model
---------------

The C model in ``dv/model`` follows this page. It adds with the host FP32
arithmetic under round to nearest, uses the C library ``fmaf`` for the MACs
(checked against softfloat ``f32_mulAdd``), and forms each upward add as the
round-to-nearest sum plus one ulp when the exact two-sum error is positive,
so it never changes the FPU rounding mode. The threshold comparison holds
both sides as exact double-double values. The model also keeps the former
rule ``n = b`` behind an option so that results can be compared with a
checker that still uses it.
