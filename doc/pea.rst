Array (mld_pea)
===============

mld_pea is a weight-stationary array of ``ROWS`` rows by ``PCOLS = DCOLS + 3``
physical columns. Physical columns ``0 .. DCOLS-2`` hold narrow PEs with an
8-bit weight significand. Physical columns ``DCOLS-1 .. DCOLS+2`` hold wide
PEs, whose weight is an FP32-form value with a 24-bit significand or a signed
16-bit integer. Every PE keeps two weight buffers. Activations reach the PEs
through a pipelined broadcast tree outside the PEs, and each column passes its
partial sum down one PE every ``L`` cycles. The result of row ``ROWS-1`` of
every column leaves the array in the same cycle, together with the row's
valid and tag from a single row-valid pipeline.

The RTL is in ``rtl/pea/`` (file list ``rtl/pea/pea.f``). The PE core
``mld_pea_pe`` is wrapped as ``mld_pe_narrow`` and ``mld_pe_wide``, each of
which synthesizes on its own. ``mld_pea_fma`` holds the multiply-add pipeline
shared by both, ``mld_pea_col`` one column with its remap multiplexer and load
pipeline, and ``mld_pea_bcast`` the activation tree. The bound checker is
``rtl/pea/mld_pea_chk.sv``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``feed_act``
     - ``ROWS*MLD_ACT_W``
     - activation lanes, lane ``k`` skewed by ``L*k`` cycles
   * - ``feed_row_valid``, ``feed_row_tag``
     - 1, ``MLD_RT_W``
     - row entering row 0, at lane 0 timing
   * - ``feed_wld_valid``, ``feed_wld_k``, ``feed_wld_buf``, ``feed_wld_int``
     - 1, ``$clog2(ROWS)``, 1, 1
     - one weight row per cycle, its row index, target buffer and INT mode
   * - ``feed_wld_narrow``
     - ``DCOLS*MLD_OP_W``
     - weights of logical columns ``0 .. DCOLS-1``
   * - ``feed_wld_wide``
     - ``2*MLD_WOP_W``
     - weights of logical columns ``DCOLS`` and ``DCOLS+1``
   * - ``feed_wld_sel``
     - ``PCOLS*MLD_SEL_W``
     - remap select of each physical column, sampled with each weight row
   * - ``pea_res_valid``, ``pea_res_valid_dup``
     - 1, 1
     - result row valid and its separately built duplicate
   * - ``pea_res_tag``, ``pea_res_data``
     - ``MLD_RT_W``, ``PCOLS*32``
     - row tag and one 32-bit result per physical column

Latency
-------

A row that enters with ``feed_row_valid`` in cycle ``t`` leaves with
``pea_res_valid`` in cycle ``t + MLD_PEA_LAT``, where

``MLD_PEA_LAT = mld_pea_lat(ROWS, L) = MLD_PEA_BC + MLD_PEA_PRE + L * ROWS = 4 + L * ROWS``

The two broadcast stages (``MLD_PEA_BC``) bring lane ``k`` to the PEs of row
``k``. The two product stages (``MLD_PEA_PRE``) read the weight buffer,
multiply and normalize the product before the partial sum arrives. Each PE
then takes ``L`` cycles to add. With ``L = 3`` the latency is 100 cycles at
full size and 28 at the reduced size. Include ``mld_pea_defs.vh`` and call
``mld_pea_lat(ROWS, L)`` if your unit needs the figure.

``L`` must be at least 3, because the add pipeline has three stages. A larger
``L`` pads each PE's output with registers. ``DCOLS`` must be at least 3.

Numerics
--------

Every PE computes the exact product of its activation and weight and adds it
to the incoming partial sum with exactly one round to nearest even to FP32.
The result equals softfloat ``f32_mulAdd`` on the widened inputs. Subnormal
inputs and results are kept, a NaN result is ``0x7FC00000``, ``inf * 0`` and
``inf - inf`` give NaN, and an overflow gives a signed infinity. An exact
cancellation gives +0. The partial sum entering row 0 is +0.

In INT mode the product of an INT8 activation and an INT8 (narrow) or INT16
(wide) weight is added with INT32 wraparound. The mode is taken from
``feed_wld_int`` of the weight row, stored beside the weight.

A skipped activation or weight adds no term, so the partial sum passes through
unchanged (bit for bit, including a NaN).

Two flags clear a sign before the multiply. A lane whose ``magrow`` bit is set
makes every PE of that row use ``|b|``. A column whose selected logical column
is ``DCOLS+1`` (the magnitude column) uses ``|a|``. The column derives that
flag from its select at the top of the load pipeline and stores it with the
weight, so it follows the tile that loaded it. Both flags apply in INT mode
too, where ``|-128|`` is 128.

Remap
-----

Each physical column ``p`` chooses its logical column with its select code
when a weight row enters. Only wide columns can reach logical columns
``DCOLS`` and ``DCOLS+1``.

.. list-table::
   :header-rows: 1

   * - Select
     - Logical column
     - Allowed at
   * - ``MLD_SEL_P0``
     - ``p``
     - every column
   * - ``MLD_SEL_M1``
     - ``p-1``
     - every column
   * - ``MLD_SEL_M2``
     - ``p-2``
     - every column
   * - ``MLD_SEL_P1``
     - ``p+1``
     - ``DCOLS-1`` and ``DCOLS`` only

A select that names a logical column outside ``0 .. DCOLS+1``, or
``MLD_SEL_P1`` elsewhere, loads a skipped weight, so the column returns the
sum of nothing (+0 or 0). You can use this to park a disabled column.

A wide column that selects a logical data column widens the narrow weight.
An FP weight keeps its exponent and has its significand shifted left by 16.
An INT8 weight is sign-extended to 24 bits. Note that a plain shift would
multiply an INT weight by 65536, so INT mode must not use it.

Inside the column an INT weight is held as sign and magnitude, so the PE
negates only the 8-bit activation. The PE modules take the weight in that form
(``mld_pe_narrow`` a narrow operand, ``mld_pe_wide`` a wide weight, with
``sign`` and ``sig`` holding sign and magnitude in INT mode).

Weight loading
--------------

Every column has its own load pipeline. A weight row sent in cycle ``w`` with
``feed_wld_k = k`` is written into buffer ``feed_wld_buf`` of PE ``k`` at the
end of cycle ``w + 2 + L*k``. A data row that enters in cycle ``t`` reads the
buffer named by its lane's ``bufsel`` bit at PE ``k`` in cycle ``t + 2 + L*k``.
Because both move down at ``L`` cycles per row, their order at row 0 holds all
the way down. Two rules follow.

1. The first weight row of a pass must be sent after the last row of the pass
   two earlier on the same buffer has entered row 0. This covers every row
   that reads the buffer, check rows included, not just the data rows.
2. The first row of a pass must enter no earlier than ``ROWS`` cycles after the
   pass's first weight row, with the weight rows sent on consecutive cycles in
   ascending ``k``.

One cycle of slack remains on rule 1, so a load sent in the same cycle as the
last reader enters is still safe. The array does not check the rules itself.

The bound checker does. It numbers the passes of each buffer from the rows
that enter row 0, counts the loads of each buffer at every PE and requires
every row to read the weights of its own pass. A data row on the other buffer
than the data row before it starts a pass. A check row (a row kind other than
``MLD_RK_DATA`` in ``feed_row_tag``) belongs to the last pass on its own
buffer, because the check rows of an FP pass can enter among the data rows of
the next pass (doc/feed.rst, Rows). The checker therefore assumes that passes
alternate buffers, that every pass has at least one data row, that its check
rows follow its last data row and that every pass reloads all ``ROWS`` rows.
Set its ``RELOAD_CHECK`` parameter to 0 if a pass can reuse the weights of the
pass two earlier. The pass count is then not used, and the checker only
reports a buffer that was never loaded and a load that lands between two rows
of the same pass.

Checker
-------

``mld_pea_chk`` is bound into every ``mld_pea`` instance.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Fails when
   * - ``a_valid_dup``
     - ``pea_res_valid`` and ``pea_res_valid_dup`` differ
   * - ``a_valid_known``
     - ``feed_row_valid`` or ``feed_wld_valid`` is unknown
   * - ``a_wld_k_range``
     - a weight row names a PE past ``ROWS-1``
   * - ``a_sel_legal``
     - ``MLD_SEL_P1`` is sent to a column other than ``DCOLS-1`` or ``DCOLS``
   * - ``a_load_trails_reader``
     - a PE reads a buffer that was reloaded after an earlier row of the same pass read it, or that already holds the weights of the pass two later
   * - ``a_load_before_reader``
     - a PE reads a buffer that was never loaded, or whose weights for the row's own pass have not arrived

Tests
-----

.. list-table::
   :header-rows: 1

   * - Target
     - Contents
   * - ``make test-pea_pe``
     - 80,000 single multiply-adds on a narrow and a wide PE (random, corner and cancelling operands of every format, arbitrary partial sums) against softfloat
   * - ``make test-pea_unit``
     - the array at 8 x 11 with 60 passes of mixed formats, remap maps, skips, magnitude rows and double-buffered loads at the tightest legal timing, and 16 passes followed by their check rows, where the FP check rows of nine passes (five on buffer 0, four on buffer 1) enter among the data rows of the next pass. Then three programs that break the rules, which the checker must report: a load ahead of the last row of the pass two earlier (rule 1), a first row ahead of its last weight row (rule 2), and a load ahead of the check rows of the pass two earlier that follow data rows of the next pass (rule 1)
   * - ``make test-pea_full``
     - the array at 32 x 6 with 24 passes, and 24 passes followed by their check rows, where the FP check rows of five passes enter among the data rows of the next pass, for full-depth columns (outside the regression, because of its build time)

The testbench unpacks the stored formats into operands itself, and the
expected results come from ``dv/pea/pea_ref.py`` (ml_dtypes decode and
softfloat ``f32_mulAdd``). The vector generators write into ``build/pea/``.

Timing
------

``make syn-units`` synthesizes one narrow and one wide PE with Yosys and times
them with OpenSTA against the ASAP7 RVT slow-corner libraries at 2.5 ns. The
scripts in ``syn/`` take any top module and file list
(``make syn-unit SYN_TOP=... SYN_FILES=...``) and exit with an error if a
report section is missing. Inputs are driven by a ``BUFx2`` with zero input
delay, and no wire load is applied.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Area (um2)
     - Worst slack (ps)
   * - ``mld_pe_narrow``
     - 3,231
     - 415
     - 465.0
   * - ``mld_pe_wide``
     - 4,186
     - 530
     - 430.1

The figures are those of commit ``a2a4d34``. An earlier run on ``758d9ac``
gave +511 ps with the critical path in add stage A2 of the narrow PE, and
+386 ps in the buffer select and 8 x 24 multiply of the wide PE. With the
exponent subtract moved out of stage A2, both PEs meet 400 MHz with
``L = 3``. The adders are Yosys ripple structures, so the place-and-route flow
can be expected to do better.
