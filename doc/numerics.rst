Numerics
========

This page fixes every rounding the engine performs, so that the reference
model reproduces FP results bit for bit, and derives the FP check threshold.
Throughout, ``u = 2^-24`` is the unit roundoff of FP32 with round to nearest
even, and ``P = ceil(K/32)`` is the number of passes of a tile.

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
its 8 most significant significand bits, digit 1 is ``s - d0`` truncated the
same way, and digit 2 is ``s - d0 - d1``. All three are exact and fit the
narrow operand. mld_chk recombines ``(r0 + r1) + r2`` with round to nearest
even. The magnitude row is the magnitude column sum rounded up (toward
+infinity) to an 8-bit significand.

The checksum weight ``r_k`` is the interleaved sum of the valid weights of
row k, and the magnitude weight is the interleaved magnitude sum of their
absolute values. In INT mode both are exact. The weight check row has every
activation equal to one and every weight as loaded.

FP threshold
------------

A check compares two values ``x`` and ``y`` that are computed from the same
exact sum by different sequences of roundings. A check passes when

``|x - y| <= kappa * 2^-24 * mag + n * 2^-149``

where ``mag`` is the magnitude that bounds every partial result of both
sequences (the row's magnitude column value, or the column's magnitude row
value, or the per-column weight magnitude sum). The difference is evaluated
exactly, without rounding, and compared in a wider format.

Each rounding in the normal range changes its result by at most ``u`` times
its magnitude, and every partial result is bounded by ``mag``. A rounding in
the subnormal range adds at most ``2^-150`` absolute error, which the ``n``
term bounds with a factor of two to spare. The rounding counts per check
are:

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

With ``D = max(M_t, 32)`` the base count is

``b = 4 * (K + P) + 2 * ceil(D/4) + 8``

and the engine uses ``n = b`` and ``kappa = b + (b >> 4) + 1``. The margin of
one sixteenth covers the second-order terms (every count times ``u`` is far
below 2^-4) and the magnitude row's rounding through the array. Both are
integers computed from K and M_t with adds and shifts.

A check whose inputs include a NaN or an infinity, or whose magnitude or
threshold overflows FP32, is not evaluable and counts as a data exception.
