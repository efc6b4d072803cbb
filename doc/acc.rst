Accumulator
===========

mld_acc adds every pass of a tile into the tile's partial sums and hands the
finished rows of the last pass to mld_chk and mld_vpu. It has one lane per
physical column (``PCOLS = DCOLS + 3``), so a fault in an adder or a RAM lane
is repaired by the same column remap as a fault in the array. The accumulator
never stalls. It accepts one row per cycle on ``pea_res_valid`` for as long as
the array sends them.

Storage
-------

Every lane word is 32 bits with its own Hsiao SECDED code (39 bits, through
``mld_secded_enc`` and ``mld_secded_dec``). The rows are split by parity into
two banks. A row is always written whole, so every bank is one
``mld_ram_sp`` of 256 words by ``PCOLS * 39`` bits (1,365 bits at full size),
which the wrapper builds from ASAP7 fakeram macros. The accumulator holds 512
rows. A tile uses rows 0 to ``MROWS + 5`` at most (262 rows with six check
rows).

Pass handling
-------------

The row tag decides what happens to a row:

.. list-table::
   :header-rows: 1

   * - Tag
     - Action
   * - ``FIRST`` only
     - write the array result
   * - neither
     - read, add, write back
   * - ``LAST`` only
     - read, add, forward to mld_chk and mld_vpu
   * - ``FIRST`` and ``LAST``
     - forward the array result unchanged

INT rows (tag bit ``INTM``) add modulo 2^32. FP rows add with round to nearest
even, with subnormals kept and the canonical NaN ``0x7FC00000``, exactly as
softfloat ``f32_add``. The FP adder has two pipeline stages.

Pipeline
--------

A row is read in stage 0 and written back from stage 5. Because the distance
is odd and consecutive rows alternate banks, the read and the write of a cycle
normally fall on different banks. After an odd gap between rows they can meet
on one bank. The read then wins and the write waits in that bank's write queue
(two entries), which drains on the next cycle in which the bank is not read.
Its bound rests on one rule that you must keep at the input: two rows of the
same parity never arrive in consecutive cycles. mld_feed keeps it by padding
every pass to an even number of row slots.

A read must see the newest value of its row, even when that value is still in
the pipeline. The value is taken, newest first, from the adder output (a row
updated two, three or four cycles earlier), stage 5, the write queue, and
finally the RAM. A row can therefore come back as soon as two cycles later,
which happens with one-row passes. The write queues are searched for the
whole row number in both banks, because a queue only holds rows of its own
bank.

Every select that reaches all lanes is decided one cycle early and kept once
per lane: the bank of the RAM read, the stage 4 and queue forwards, the
first-pass forward into stage 2, the late forward of the adder output and the
first-pass result select. A first-pass row forwarded from stage 3 is taken
into the stage 2 register, so the adder loop passes a single 2:1 select per
lane. The bank ports and the write queues take the bank of a read from a
register loaded from ``pea_res_tag``, not from the stage 0 tag.

.. list-table::
   :header-rows: 1

   * - Output
     - Cycles after ``pea_res_valid``
   * - ``acc_fin_valid``
     - 6
   * - ``acc_out_valid``
     - 6
   * - ``acc_ecc_corr``
     - 4

ECC
---

``acc_ecc_corr`` counts the lane words corrected in one cycle (up to
``PCOLS``). Only words that are really used are counted. A lane word with a
double-bit error is added as read, and the lane is marked in the row's
``acc_fin_dbe`` bit. In a middle pass the sum is written back with check bits
0 and 1 inverted, so the next read reports the error again and it reaches
mld_chk on the last pass.

``acc_ecc_corr_tag`` gives the job tag of the row whose words were counted.
The accumulator takes the tag from ``rcv_iss_job`` on the issue handshake and
keeps it per slot, next to the lane map.

Output remap
------------

The data rows (kind ``DATA``) of a last pass also go to mld_vpu on
``acc_out_*``. Logical lane ``l`` takes physical lane ``l + s``, where ``s``
is field ``l`` of the lane bus captured for the tile's slot on the issue
handshake (``rcv_iss_valid & feed_iss_ready``). The values 0, 1 and 2 are
defined. Value 3 selects ``l``.

Depthwise and pooling tiles send no rows through the array, so the
accumulator sees only their issue. It has no tile count or slot state that
waits for rows. The lane map of such a slot is stored and never read, because
the accumulator does not receive the tile record and cannot tell the tile kind.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``rcv_iss_valid``, ``feed_iss_ready``
     - 1
     - issue handshake
   * - ``rcv_iss_slot``, ``rcv_iss_lane``, ``rcv_iss_job``
     - 2, ``DCOLS*2``, 1
     - slot, output lane map and job tag of the issued tile
   * - ``pea_res_valid``, ``pea_res_tag``, ``pea_res_data``
     - 1, 17, ``PCOLS*32``
     - array result row
   * - ``acc_fin_valid``, ``acc_fin_tag``, ``acc_fin_data``, ``acc_fin_dbe``
     - 1, 17, ``PCOLS*32``, ``PCOLS``
     - every row of a last pass, all physical lanes
   * - ``acc_out_valid``, ``acc_out_tag``, ``acc_out_data``
     - 1, 17, ``DCOLS*32``
     - data rows of a last pass in logical order
   * - ``acc_ecc_corr``, ``acc_ecc_corr_tag``
     - ``clog2(PCOLS+1)``, 1
     - corrected lane words in the cycle, and the job tag of their row

Assertions
----------

``rtl/acc/mld_acc_bind.sv`` binds these checks to every instance:

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``queue_bound``
     - a write queue never overflows
   * - ``bank_alternate``
     - rows of one bank never arrive in consecutive cycles
   * - ``row_leaves``, ``row_not_duplicated``
     - every last-pass row leaves exactly once, in order, six cycles later
   * - ``forward_value``
     - the value added to a row equals the newest value written for it
   * - ``select_copies``
     - every per-lane copy of a select equals its single-flop original

Verification
------------

``make test-acc_unit`` runs ``dv/acc`` at the reduced size. It checks the FP
adder alone on 50,000 operand pairs against softfloat, then sends about 8,000
rows: one-row passes that need forwarding at a distance of two cycles, 40
random INT and FP tiles with gaps inside and between passes, single-bit and
double-bit errors injected into the RAM model, and one tile of 258 rows over
24 passes. Every finished and output row is compared with a Python model, and
the test fails if no write went through a write queue. Each issue carries a
job tag that changes every third issue, and the corrections counted for each
tag must equal the generator's count for that tag. At the top level,
``top_count_jobs`` flips one bit of an accumulator word of a job while the
job ahead of it may still run, and requires exactly one correction in that
job's status record.

Timing
------

Run ``make synth-acc`` to synthesize the accumulator at full size with the
fakeram macros. The per-lane selects are registers marked keep, which the
synthesis script preserves. The measured figures are in
``doc/implementation.rst``.
