Stuck-at fault campaign
=======================

The campaign measures how many permanent faults in one processing element the
ABFT checker catches. Yosys synthesizes one narrow PE (``mld_pe_narrow`` with
``L = 3``) into a netlist of simple gates, and kyupy simulates every
collapsed stuck-at fault of that netlist cycle by cycle over the operands
that the PE sees in a set of workloads. The faulty PE outputs are carried
down the rest of their column, replace that column's results in the C
reference model through ``mld_model_set_hook``, and the model's checker
judges each tile. Faults are classified as in "Algorithm-based Fault
Tolerance for RISC-V Vector Processors in Safety-critical AI Applications",
section IV.

Running the campaign
--------------------

``make faults`` runs the whole campaign and prints the result table, every
undetected fault above the threshold and the run time. It exits with an
error if a detection rate misses its target. The per-fault classes go to
``build/fault/faults.csv`` and the log to ``build/fault/campaign.log``. The
run takes 9 to 11 minutes on 2 cores of a busy machine.

``make test-fault_smoke`` is the regression version (see `Smoke test`_).

Both need Yosys and the Python packages ``kyupy`` (which brings ``lark``),
``numpy`` and ``ml-dtypes``. kyupy prints a warning that Numba is missing.
You can ignore it, because the campaign injects faults through a Python
callback that Numba would not compile anyway.

You can pass options to ``dv/fault/run_fault.sh full`` directly:

.. list-table::
   :header-rows: 1

   * - Option
     - Default
     - Effect
   * - ``--lane``
     - 16
     - row of the PE in its column
   * - ``--pcol``
     - 5
     - physical column of the PE (a narrow data column)
   * - ``--sample N``
     - 0 (all faults)
     - draw N collapsed faults uniformly with ``--seed``
   * - ``--seed``
     - 2024
     - seed of the workload data and the sample
   * - ``--only TEXT``
     - all workloads
     - run the workloads whose name contains TEXT
   * - ``--jobs``
     - 2
     - processes for simulation and classification

Netlist and fault list
----------------------

``dv/fault/mld_fault_syn.ys`` reads the three PE sources, runs ``synth
-flatten``, turns enable flops into plain flops and multiplexers with
``dffunmap`` and maps the logic with ``abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX``.
``dv/fault/run_fault.sh`` then writes the netlist with ``write_verilog
-noattr -noexpr`` to ``build/fault/mld_pe_narrow_gl.v`` (under
``build/cov/build`` in ``make coverage``).

.. list-table::
   :header-rows: 1

   * - Cell
     - Count
   * - NAND
     - 1191
   * - AND
     - 599
   * - MUX
     - 457
   * - OR
     - 272
   * - XOR
     - 169
   * - NOT
     - 166
   * - XNOR
     - 147
   * - NOR
     - 111
   * - flop
     - 361

``dv/fault/mld_fault_net.py`` loads the netlist into kyupy with a small
cell library for the Yosys gates. It first removes alias nets that nothing
reads. Note that this step is needed for correct results, because kyupy never
schedules a net that has one unread branch, and the gates behind it then
read zero without any warning.

Every line of the netlist (stems and fanout branches) gets a stuck-at-0 and
a stuck-at-1 fault, 20,922 in all. The clock net is left out because the
simulator does not model it. Equivalent faults are collapsed through
buffers, inverters, flops, single-branch nets and the controlling input
value of AND, NAND, OR and NOR gates, which leaves 11,794 faults. Each
collapsed fault is simulated once and counted once.

Stimulus
--------

The PE under test sits at lane 16 of physical column 5, a narrow column with
the data role. For every pass of that column the model's hook delivers the
activation of every lane and row, the weight of every lane and the row
kinds. The PE is driven with the operands as the array would present them:

* Activations of data rows and all weights are coded with
  ``mld_model_unpack``. INT8 weights are given as sign and magnitude.
* Check row activations are taken from the hook.
* ``magrow`` is set on the magnitude row and the magnitude weight check row, ``bufsel`` selects the buffer of
  the pass and ``pe_wld_absa`` is 0.
* The partial sum entering lane 16 is the fault-free sum of lanes 0 to 15.

Each row occupies one cycle. If ``pe_act`` carries a row in cycle ``c``,
``pe_psum_in`` carries its partial sum in cycle ``c + 2`` and
``pe_psum_out`` its result in cycle ``c + 5``. Passes alternate between the
two weight buffers. The weight of a pass is loaded with one
``pe_wld_valid`` cycle halfway through the previous pass, and two idle
cycles with a skipped activation separate the passes. All passes of all
workloads form one stream of 2,193 cycles (2,098 rows in 39 passes, on commit ``a2a4d34``).

Two checks run on every campaign. The lane sums computed by the campaign
must reproduce the model's pass results bit for bit on every row, and the
fault-free netlist must reproduce the expected lane 16 result on every row.
Either mismatch stops the run.

Fault simulation and checking
-----------------------------

kyupy's logic simulator runs all faults in parallel, one fault per
simulation slot and the fault-free PE in slot 0. A callback forces the
faulty line's value in its slot after every gate evaluation, and the flops
carry the state from cycle to cycle. The fault list is split over two
processes.

A fault that changes no lane 16 result is safe. For any other fault, its
lane 16 results run through lanes 17 to 31 with fault-free arithmetic
(FP32 fused multiply-add with one rounding, or INT32 wraparound). A skipped
lane passes the partial sum on unchanged. The resulting column replaces the
pass results of column 5 in ``mld_model_tile``, which returns the verdict and
the C block of the tile.

Classification
--------------

.. list-table::
   :header-rows: 1

   * - Class
     - Condition
   * - safe
     - C equals the fault-free C
   * - dangerous detected
     - C differs and the verdict is not pass
   * - dangerous undetected below threshold
     - C differs, the verdict is pass, and every differing element is within the FP threshold
   * - dangerous undetected above threshold
     - C differs, the verdict is pass, and at least one element exceeds the threshold

The threshold of element ``(i, j)`` is the checker's own,
``kappa * 2^-24 * mag + n * 2^-149`` with ``kappa`` and ``n`` of the tile and
``mag`` the smaller of row ``i``'s magnitude column value and column ``j``'s
magnitude row value in the fault-free tile. The comparison is made by
``mld_model_fp_check``. In INT8 mode every difference is above the
threshold.

A fault is classified once per workload. A workload that spans two tiles
counts as detected only when every tile with a changed C was detected.
Otherwise the worst undetected tile decides. Safe faults that still made the
checker fail (a check row hit, but no output changed) are counted in the
``Flagged`` column and stay safe.

Two detection rates are reported, over all (fault, workload) pairs of a mode:

* the rate, detected divided by all dangerous
* the rate with below-threshold faults counted as safe, detected divided by
  detected plus undetected above threshold

The 95% intervals printed with the totals are Wilson score intervals.

Workloads
---------

Every workload multiplies two square matrices of the given size with raw
output at the tile level (FP32 or INT32). A and B are drawn uniformly and
rounded to the operand format with seed ``2024 + 101 * index``. A size above
32 is split into N stripes of 32 columns and the rest, and column 5 is a
data column in each stripe.

.. list-table::
   :header-rows: 1

   * - Format
     - Sizes
     - Values
   * - BF16
     - 30, 40, 50, 60
     - (-1, 1) and (-100, 100)
   * - INT8
     - 30, 40, 50, 60
     - every code from -128 to 127

Results
-------

All 11,854 collapsed faults on all 12 workloads (``make faults``, lane 16 of
column 5), measured on commit ``a2a4d34``, whose RTL and model the design as
it lands keeps. 9,099 faults change the PE output on at least one row. The
run took 649 s on two jobs beside two layouts.

.. list-table::
   :header-rows: 1

   * - Workload
     - Safe
     - Flagged
     - Detected
     - Below
     - Above
     - Rate
     - Rate, below as safe
   * - BF16 30x30 (-1,1)
     - 5899
     - 155
     - 4090
     - 1865
     - 0
     - 68.68%
     - 100.00%
   * - BF16 30x30 (-100,100)
     - 5534
     - 153
     - 4287
     - 1983
     - 50
     - 67.83%
     - 98.85%
   * - BF16 40x40 (-1,1)
     - 5274
     - 94
     - 4067
     - 2513
     - 0
     - 61.81%
     - 100.00%
   * - BF16 40x40 (-100,100)
     - 5537
     - 109
     - 4199
     - 2118
     - 0
     - 66.47%
     - 100.00%
   * - BF16 50x50 (-1,1)
     - 4991
     - 132
     - 4419
     - 2444
     - 0
     - 64.39%
     - 100.00%
   * - BF16 50x50 (-100,100)
     - 4725
     - 161
     - 4308
     - 2821
     - 0
     - 60.43%
     - 100.00%
   * - BF16 60x60 (-1,1)
     - 4980
     - 133
     - 4213
     - 2661
     - 0
     - 61.29%
     - 100.00%
   * - BF16 60x60 (-100,100)
     - 4698
     - 151
     - 3848
     - 3308
     - 0
     - 53.77%
     - 100.00%
   * - INT8 30x30
     - 9626
     - 3
     - 2228
     - 0
     - 0
     - 100.00%
     - 100.00%
   * - INT8 40x40
     - 9172
     - 3
     - 2682
     - 0
     - 0
     - 100.00%
     - 100.00%
   * - INT8 50x50
     - 9051
     - 1
     - 2803
     - 0
     - 0
     - 100.00%
     - 100.00%
   * - INT8 60x60
     - 9010
     - 1
     - 2844
     - 0
     - 0
     - 100.00%
     - 100.00%
   * - **BF16 total**
     - 41638
     - 1088
     - 33431
     - 19713
     - 50
     - 62.85%
     - 99.85%
   * - **INT8 total**
     - 36859
     - 8
     - 10557
     - 0
     - 0
     - 100.00%
     - 100.00%

INT8 detects every dangerous fault (95% interval 99.96% to 100%). In BF16
mode 99.85% of the dangerous faults are detected when the below-threshold
faults count as safe (95% interval 99.80% to 99.89%), which meets the 97%
target. Counted against all dangerous faults, the BF16 rate is only 62.85%.
Most dangerous BF16 faults disturb the low significand bits of the FP32 sum
by less than the rounding tolerance that the checker must allow, so they
cannot be detected by a threshold check and are as harmless as the rounding
itself.

The 50 undetected faults above the threshold all occur on BF16 30x30
(-100,100), each with an output error of 1.01 times that element's
threshold. A threshold check can pass such an error, because the fault-free
row and column sums already differ by their rounding and that difference
can cancel part of the error. The run prints all 50 with their netlist
sites.

The run before it, on commit ``fe88aa1`` and before every pass gained the
magnitude weight check row, collapsed the faults to 11,794 and gave 100%
(10,583 of 10,583) for INT8, and 99.83% (60.36% of all dangerous faults)
for BF16.

Smoke test
----------

``fault_smoke`` runs 300 collapsed faults drawn with seed 2024 on BF16 30x30
(-1,1) and INT8 30x30, plus four probe faults, in about 25 seconds. It
passes when every one of these holds:

* The fault-free netlist matches the model on every row.
* Stuck-at-1 and stuck-at-0 on ``pe_psum_out[31]`` are detected on both
  workloads.
* Stuck-at-0 on ``pe_wld_absa`` is safe on both workloads, because a data
  column never sets it.
* Stuck-at-1 on ``pe_wld_absa`` is not safe on the BF16 workload, because
  negative activations then lose their sign.
* At least one fault is detected.

Limitations
-----------

* One narrow PE at one position is covered. The wide PEs, the column load
  pipeline, the broadcast tree and every other unit are outside the
  netlist.
* Faults are permanent single stuck-at faults. Transient faults, bridging
  faults and delay faults are not simulated, and faults on the clock net are
  left out.
* The weight loads reach the PE ports directly, and idle cycles carry a
  skipped activation with a zero partial sum. The array may present other
  values between rows, which cannot change a result but can change when a
  fault in a weight buffer is first seen.
* Only data column operands are used, so the magnitude column path
  (``pe_wld_absa`` set) is never exercised as intended.
* Results are judged at the tile's raw output. Recovery (retry with a
  witness column) and the post-processor are not part of the campaign.
