Verification
============

Every expected value in the test suite comes from one transaction-level
reference model or from an independent implementation, never from the
design. The model is written from the specification pages alone, without
reading the RTL. Where the model and the RTL disagree, the specification
decides which one is fixed.

Reference model
---------------

The model is C99 in ``dv/model`` (``mld_model.c`` for formats, tiles and the
checker, ``mld_model_job.c`` for descriptors, recovery and jobs). It is built
with ``-O2`` and no machine-specific flags, as a shared library for Python
(``build/model/libmld_model.so``) and as C sources compiled into Verilator
testbenches. The sources are also valid C++, because Verilator compiles them
as C++.

.. list-table::
   :header-rows: 1

   * - Entry point
     - Use
   * - ``mld_model_job``
     - top-level scoreboard: descriptor and memory image in, C, dump area, status record and counters out
   * - ``mld_model_tile``
     - unit testbenches: logical outputs, finished physical rows, mld_cse sums and the verdict record of one tile
   * - ``mld_model_recover``
     - mld_rcv decision for one verdict (release, retry with witnesses, commit, fatal)
   * - ``mld_model_validate``, ``mld_model_crc32``
     - descriptor error code and CRC-32
   * - ``mld_model_decode``, ``mld_model_unpack``, ``mld_model_encode``, ``mld_model_fma``
     - format helpers for mld_feed, mld_pea and mld_vpu tests
   * - ``mld_model_set_stuck``, ``mld_model_set_hook``
     - replace one physical column's pass results (stuck output bit, or a callback that sees the column's operands)

You import the DPI functions from ``mld_model_pkg`` and compile
``mld_model.c``, ``mld_model_job.c`` and ``mld_model_dpi.c`` with the
testbench. Verilator passes only fixed-size unpacked arrays to the open-array
arguments, so you copy memory into a fixed-size byte array before calling
``mld_model_job_dpi``. The option words select the build (``ROWS``,
``DCOLS``, scratchpad size), the tile height M_t, the ring index, the
committed fault map and the rule for ``n``.

Model decisions
---------------

These points were open in the specification and are fixed by the model.
The units follow them.

.. list-table::
   :header-rows: 1

   * - Point
     - Decision
   * - tile height
     - the planner's choice from the region plan in doc/cmd.rst (the first of 256 down to 8 that fits), unless the option word gives M_t
   * - tile order and stripes
     - M-tiles outer, N-stripes inner. A stripe is ``DCOLS`` wide, or ``DCOLS - 1`` with two committed columns, starting where the previous one ended
   * - unused data columns of an edge tile
     - role off, not summed and not checked
   * - check row order
     - digit 0, digit 1, digit 2, magnitude, weight check
   * - format pairs
     - INT8 inputs allow INT8 and raw INT32 output, FP inputs allow E4M3, E5M2, BF16 and raw FP32. Others give FORMAT
   * - flags
     - clip without INT8 output, ReLU with raw output, and dump with check rows off give FLAGS
   * - K and N limits
     - ``ceil(K/32) * 32 * esize`` at most 2592 bytes and N at most 4096 at 512 KiB, 256 bytes and 512 at 64 KiB. A job with the dump flag that fits at no tile height also gives LIMIT
   * - regions for WINDOW and ALIGN
     - A, B, C and status always, parameters unless the output is raw, dump when flagged. The dump extent assumes stripes of ``DCOLS - 1`` columns
   * - status on a failed descriptor
     - never written after a CRC failure. Otherwise written when the status address is aligned and inside the window
   * - dump area
     - 4 KiB per tile in planner order. Words 0 to 255 hold the checksum column, 256 to 511 the magnitude column, 512 onward the recombined checksum row by logical column (the corner at ``512 + DCOLS``), and 576 onward the magnitude row
   * - INT8 requantization
     - ``q = rne((acc + bias) * multiplier / 2^shift) + zero point``, then ReLU at the zero point, clip, and saturation to INT8
   * - FP output
     - ``acc * scale`` and ``+ bias`` in FP32, each rounded to nearest even as in doc/vpu.rst, the residual add when flagged, ReLU, then round to nearest even with saturation of finite values (E4M3 also saturates infinity)
   * - witness without an evaluable check
     - counted as a failing witness, so the column is committed as permanent
   * - new column beside two committed ones
     - the tile is run again on the same map as its witness run. It is released as transient if that run passes and fatal if that run is located on one of its columns again. Any other failure follows the decision table
   * - narrowed tile
     - stripes keep the width of the job's start, and the last column of a tile that ran narrowed is computed afterwards by a tail run from the start of its 32-bit staging word

The INT8 and FP epilogue follow doc/vpu.rst. The model formerly used one
fused multiply-add for the FP scale and bias, which doc/vpu.rst does not
allow.

The K limit is applied as the formula of the command unit guide. For BF16
at 512 KiB this allows K up to 1280, because ``ceil(1296/32) * 32 * 2`` is
2624 bytes. The guide's example value of 1296 does not meet its own rule.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Target
     - Covers
   * - ``model_py``
     - ``make test``
     - decode of every code against ml_dtypes, encode with round to nearest even against ml_dtypes, 12,000 MACs against softfloat ``f32_mulAdd`` (random bits, narrow products, subnormal accumulators), upward adds against softfloat, CRC-32 against zlib, the accumulation order against a softfloat emulation, INT8 tiles against NumPy, the 2x2 example with its checksums, 54 fault-free FP tiles in six value sets, the subnormal counterexample, stuck output bits and a weight fault located, mirror failure as observer, job-level requantization, raw output, permanent and transient repair, a witness with an unevaluable check committed, a permanent and a transient third column, the remap with wide-column faults, every descriptor error code up to RESERVED, the K and N limits of both builds at and one step past the edge, LIMIT for a dump that fits at no tile height, and the tile height of four jobs
   * - ``model_dpi``
     - ``make test``
     - the 2x2 job and descriptor CRC through the DPI package in Verilator
   * - ``model_recover``
     - ``make test``
     - the recovery decision table case by case: a witness that fails again, passes, or cannot be evaluated, two witnesses with different outcomes, a new column beside two committed ones whose rerun passes, is located again, fails unlocated or is located on another column, one committed and two new columns, a second wide column, plain retries, the attempt limit and the mirror streak
   * - ``falsealarm``
     - ``make falsealarm``
     - 100,000 fault-free FP tiles (M_t 30 to 64, K 30 to 96, 32 columns, E4M3, E5M2 and BF16) in the sets (-1,1), (-100,100), cancelling columns, tiny values, all-negative B columns and +-0.5 weights with zero row sums. It fails at one false alarm or more and reports the old rule ``n = b`` beside the specified one

Top-level tests
---------------

The top-level testbench and its full test list are described in
``dv/top/README.rst``. Every W beat that the engine sends is checked as it is
sent against the expected image, which already holds the model's final
result, so a corrupted or repeated write fails the test even when a later
write would repair it. These tests exercise the model's recovery decisions
through the design.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Checks
   * - ``top_repair``
     - both
     - bit 5 of physical column 2 stuck at 1 on ``u_pea.pea_res_data`` for two jobs: C bit-exact, ``FAULT_MAP`` holds column 2, ``CNT_REPAIRS`` 1, ``CNT_RETRIES`` at least 1, and the second job adds no retry. Bit 20 of column 5 flipped in four rows of the first tile: C bit-exact, ``FAULT_MAP`` 0, ``CNT_TRANSIENT`` 1, ``CNT_RETRIES`` 1. Bit 20 of the spare stuck at 1: spare committed, ``CNT_REPAIRS`` 1, no retry, C bit-exact
   * - ``top_perf_256``
     - full
     - 256x256x256 INT8 with requantized INT8 output in the native layouts, from a memory with 200 cycles of read latency, run four times with check rows on, off, off and on, each from an idle engine. At least 85% of peak (16,384 ideal cycles) on the slower run with check rows and at most 3% cost of checking on the averages
   * - ``top_desc_errors``
     - reduced
     - every validator code and FETCH, with the expected codes from the specification, which must equal the model's
   * - ``top_repair_cost_full``
     - full
     - bit 5 of physical column 2 stuck from the first, the middle and the last tile of a six-tile 128x192x128 INT8 job, judged by the recovery cost below. At most four tiles run again, and tiles issued after the last retried verdict run once within 8 cycles of their fault-free tile time
   * - ``top_transient_cost_full``
     - full
     - bit 20 of physical column 5 flipped in the first four result rows of tile 0 of the 256x256x256 INT8 GEMM from a 200-cycle memory, then in its first row only. Each case gives one retry and one transient in the model and the design and is judged by the recovery cost below
   * - ``top_rcv_paths``
     - both
     - a transient in the checksum column, a data column committed and then the spare stuck after that remap (second column, narrowed stripes), a third column (fatal, no C byte written), a lane mismatch on every tile end (fatal, no C byte written) and the spare stuck as the mirror (committed after two failing tiles, no retry). Every output byte is checked as it is written, and the registers and the status record afterwards
   * - ``top_repair_columns``
     - both
     - a second permanent column while the first is still stuck (narrowed stripes, bit-exact), a third column (witness run, then fatal, no C byte written), a lane mismatch on every tile end (fatal after the plain retry, no C byte written), the checksum column and the spare, and the spare after a one-column remap
   * - ``top_two_columns``
     - reduced
     - bit 5 of physical column 2 and bit 20 of column 5 stuck at 1 from the first tile of a 96x26x48 INT8 job with an empty map. The first run of tile 0 is located, its one witness retry passes, and any other tile that fails has its verdict before the witness verdict and takes one plain retry. Between the failed verdict and the witness verdict, mld_feed takes at most one new tile (the one already held in the issue register), and only before the witness retry. Both columns are committed, ``CNT_REPAIRS`` 2, ``CNT_TRANSIENT`` 0, ``CNT_RETRIES`` and status word 5 one more than the plain retries, and every element of C is written and bit-exact
   * - ``top_reset_recover``
     - reduced
     - bit 5 of physical column 2 stuck at 1 from tile 3 of a 96x32x48 INT8 job, and the engine reset at the first rerun seen by the tile monitor. Every register of doc/interface.rst except ``BUILD2`` reads its reset value, at least one C byte was stored and every C byte holds its old value or the model's. A fresh job with the column stuck from its first tile is bit-exact with one repair, and a clean job on the repaired map follows

Recovery cost
~~~~~~~~~~~~~

The cost of a fault is what it adds to the job. You measure the job from the
doorbell write to the rising edge of its completion interrupt, once without
the fault and once with it, both from the same engine state (an idle engine
after a warm-up job, with an empty fault map). The cost is the difference.
The limit is the sum, over the tiles that ran again, of each tile's
fault-free tile time plus 100 cycles. A tile time runs from the tile's first
array row to its verdict in the job without the fault. The span of a retried
tile from its first row to its last verdict is printed for information only,
because it also holds the cycles spent on the next tile already in flight.

The model injects the same fault as the testbench. A stuck bit goes
through ``mld_model_set_stuck`` on every attempt, and the flipped rows go
through the column hook on the first attempt of the first tile. A stuck bit
that starts at a given tile, or a second stuck column, goes through the
column hook as well (``sb_fault_stuck_from``), which counts tiles by the
hooked column's first pass, so it is used only where every tile uses that
column. Tiles
already issued when a column is committed may each take one plain retry,
so ``top_repair`` accepts from one retry up to the four slots in the
stuck-column job.

Results
-------

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``model_py``
     - passes in about 5 s
   * - ``top_repair``
     - passes in about 2 s of simulation. The stuck data column took 2 retries
   * - ``top_desc_errors``
     - passes, the model agrees with every expected code
   * - ``top_perf_256``
     - passes with bit-exact results. Four INT8 jobs run with check rows on, off, off and on, each from an idle engine 3,000 cycles after the previous event. With check rows each takes 18,287 cycles from doorbell to interrupt (89.6% of peak), without them 18,115 and 18,125, so checking costs 0.92%. A job rung within about 2,048 cycles of reset also waits for the scratchpad clear
   * - ``model_recover``
     - passes
   * - ``top_repair_full``
     - passes. With bit 5 of the spare stuck, neither the model nor the design committed the spare at the full size, because the mirror's weight check row can already hold that bit, so the test sticks bit 20
   * - ``top_repair_columns``
     - passes. The second column, the third column (its witness run and then fatal), the unlocatable fault and the two wide columns behave as specified with no corrupted byte. A data column and the spare committed during an INT8 job are followed by four-column tail runs, and status word 4 equals the model's
   * - ``top_repair_columns_full``
     - passes (54 s). Before the tail run was widened to its staging word it wrote zeros in C columns 28 to 30 of each narrowed stripe
   * - ``top_tiny_products_full``, ``top_fmap_n256_full``, ``top_raw_perf_full``
     - pass (24 s, 86 s and 77 s)
   * - ``top_repair_cost_full``
     - passes. The job takes 6,574 cycles without the fault. A fault from tile 0 reruns tiles 0 and 1 and costs 1,048 cycles (limit 1,618), a fault from tile 3 costs 631 and one from tile 5 costs 594 (limit 760 each). The spans of the retried tiles grow by 1,056 and 740 cycles, because a retry waits for the next tile's passes already in mld_feed
   * - ``top_transient_cost_full``
     - passes. The job takes 18,287 cycles without the fault and 2,080 more with either fault (limit 2,507). The four flipped bits go from 0, 1, 0 and 1, so the changes cancel in the column sum and the first verdict is unlocated. The single flip is located. Each gives one retry and one transient in the model and in ``CNT_RETRIES`` and ``CNT_TRANSIENT``
   * - ``top_rcv_paths``, ``top_rcv_paths_full``
     - pass (31 s and 51 s). At the full size the checksum flip is located on the checksum column and the spare after the remap is located on every early tile. With bit 5 instead of bit 20 on that spare, the full-size job ended FATAL after one transient (README known issues)
   * - ``top_conv_full_int8``, ``top_conv_full_bf16``, ``top_conv_full_fp8``
     - pass (119,597, 108,203 and 145,445 cycles, 349 s, 355 s and 413 s). ``top_conv_full_bf16`` had never finished, because its third job went FATAL (the last tile has a kernel row that reads only padding, and the weight check row then skipped that pass) and its fourth job then waited up to 4,000,000 cycles on the dead engine. The testbench now stops 20,000 cycles after an unexpected fatal alarm
   * - ``top_conv_pad_pass``
     - passes, INT8, E4M3 and BF16 bit-exact without a retry. Before the weight check row kept the lanes of a pass whose rows all read padding, the INT8 job ended FATAL at its first tile, with every column's weight check failing
   * - ``top_ugly``, ``top_ugly_full``
     - pass. Infinities give 4 to 8 data exceptions per job and overflows 2 to 4, and no job retries
   * - ``top_poison``, ``top_poison_full``
     - pass. Each poisoned job ends about 9,400 cycles after the poisoned response, against about 1,000 cycles for a whole job of that size, and the poisoned staging read also raises the non-fatal alarm with cause 0x10
   * - ``top_stcount``
     - passes. The job with the dropped beat ends with STCOUNT, no retry and the non-fatal alarm with cause 0x10, and the next job runs normally
   * - ``top_lane_mismatch``, ``top_lane_mismatch_full``, ``top_small_tiles``, ``top_small_tiles_full``
     - pass
   * - ``top_two_columns``
     - passes in about 4 s. Tile 0 failed at cycle 1,289 and its witness retry was taken at 1,853, after tile 2, which had been held in the issue register and then failed on the full map. Tiles 1 and 2 each took a plain retry, so the design counted 3 retries where the model, which runs one tile at a time, counts 1
   * - ``top_reset_recover``
     - passes in about 6 s. The reset came at cycle 2,780, when 1,536 of the 3,072 C bytes (four of the eight tiles) had been stored
   * - ``top_gemm_int8_full``, ``top_gemm_bf16_full``, ``top_gemm_fp8_full``, ``top_nan_a_full``, ``top_faultmap_full``
     - pass
   * - ``model_dpi``
     - passes, about 15 s of which is the C++ build
   * - ``falsealarm``
     - 0 false alarms and 0 data exceptions in 100,000 tiles (about 16,667 per set), with the specified ``n`` and with ``n = b``. The run takes about 7 minutes

Cover points
------------

The top-level testbench records these cover points:

* every verdict class, with located faults in a data, the checksum and the magnitude column
* a witness that fails again (permanent) and one that passes (transient)
* a mirror failure on two consecutive tiles
* one and two committed columns, and a fault in the spare after remap
* a non-finite operand, and a non-finite result with finite operands
* every descriptor error code and every bus error code
* M_t of 1, an odd M_t, 256, and K not a multiple of ``ROWS``

Not covered yet
---------------

* Review findings 4 (stuck weight) and 16 (accumulator lane defect) have no top-level test, because the testbench has no force on a PE weight register or an accumulator lane.
* No top-level test puts a NaN in B or produces a write DECERR.
* A forced fault can hit only bits 5 and 20 of a physical column, because a force needs a constant select.
* The model has no accumulator ECC, element counters, post-processor lane check or store beat counts, so those verdict inputs come only from the RTL tests.
* Bus errors, poison and the watchdog are outside the model. The testbench sets those status codes itself.
* The model injects a lane fault only as a stuck bit on the window stream, held for the whole job. ``top_dw_lane_fault`` compares status words 0, 1 and 4 with the model under the same fault and requires at least one retry, because every tile in flight can take its own plain retry while the model runs tiles one at a time. The pooling and residual fault tests are judged by the job's error and the bytes stored.
* The stuck-at campaign (fault_campaign.rst) covers one narrow PE only. The wide PE, the load pipelines, the broadcast tree and the other units have no stuck-at figures.

Window operations
-----------------

The model runs convolution, depthwise convolution, pooling and the residual
add inside ``mld_model_job``, so the top-level scoreboard checks a window job
exactly like a GEMM job. A convolution builds the im2col rows of each M-tile
and runs them through ``mld_model_tile_masked``, which takes a mask of the
padded taps and a mask of the reduction indices whose input channel is ``C``
or above. A masked element gives no term in any data row, check row or
weight sum, so the check rows, the verdict and the dump follow the GEMM rules
unchanged. Depthwise convolution and pooling are computed per lane in the
post-processor, with the depthwise identity check of doc/conv.rst on every
lane and output row.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model follows doc/conv.rst and the window planning of doc/cmd.rst (the
FOOTPRINT rule and the search for ``R``). Where the pages leave a point
open, the model and the tests use the reading given here, and a design that
differs fails the test that covers the point.

.. list-table::
   :header-rows: 1

   * - Point
     - Reading
   * - reserved bits of the window words
     - word 24 bits 31:24 and word 27 bits 31:8 give RESERVED
   * - window tiles
     - in the order row band, channel group, stripe, as doc/cmd.rst plans them
   * - INT8 residual add
     - the residual replaces the zero point in step 4 (``clamp(q + r, -128, 127)``), and ReLU still clamps at the zero point
   * - depthwise check
     - ``S`` and ``A`` are interleaved sums over the output row by ``ox mod 4``, ``G`` is the lane's multiply-add chain of ``|w| * A`` with round to nearest even. A check fails as not evaluable when a valid input or weight of the row is a NaN or an infinity. A failing check is unlocated, so the model counts one plain retry and then ends the job with FATAL, because its lanes have no transient faults
   * - infinite weight against padding
     - the weight check row multiplies every weight as loaded (doc/numerics.rst), so each tile of the stripe is a data exception. The outputs stay finite and must be exact

Cross-checks
~~~~~~~~~~~~

``test_window.py`` runs in ``model_py`` and compares the model with direct
loops in NumPy, using ml_dtypes for the formats. The convolution loop keeps
the engine's order (passes of ``ROWS`` reduction indices, one FP32 rounding
per term and per pass add), so the comparison is bit for bit. Products of
two narrow operands are exact in FP32, so the NumPy FP32 add after the
product rounds exactly as one fused multiply-add does.

.. list-table::
   :header-rows: 1

   * - Check
     - Cases
   * - convolution, raw output
     - INT8, BF16, E4M3 and E5M2 with 3x3, 3x3 stride 2, 3x3 dilation 2, 1x1, 5x5 with asymmetric padding and 5x5 stride 2 by 1, input channels not a multiple of 32 with NaN codes in the padding channels of the input and the weights
   * - depthwise convolution, raw output
     - the four formats, 3x3 with padding on 37 channels and 3x2 with strides and dilation on 5 channels
   * - pooling
     - max 2x2 stride 2 and average over the depthwise windows in the four formats, max with signed zeros, ties and NaN, INT8 average with ties to even
   * - residual add
     - depthwise convolution with raw FP32 and raw INT32 output, INT8 depthwise convolution requantized with an INT8 residual, ReLU and clip, and E4M3 and BF16 convolution with scale, bias, residual and ReLU
   * - infinite weights
     - BF16 convolution with +inf and -inf on taps that meet only padding: outputs finite and bit-exact, every tile a data exception
   * - depthwise check
     - a NaN input gives one data exception for the one tile that reads it, and no fault. 90 fault-free jobs (8,640 lane rows in BF16, E4M3 and E5M2, in the ranges (-1,1) and (-100,100) and with cancelling rows) give no false alarm and no data exception
   * - lane fault
     - bit 20 of lane 5 of the window stream stuck at one (``mld_model_set_lane_fault``, on data, window-sum, absolute-sum and ones pixels). Depthwise BF16 and INT8 fail on the first tile, take one retry, end with FATAL and store nothing of the tile. Max pooling in E4M3 completes with 130 wrong bytes, because the check lane repeats the same wrong input
   * - validator
     - every window code, FORMAT and FLAGS for pooling, RESERVED fields, ALIGN and WINDOW of the residual, and the convolution K limit of both builds

Top-level tests
~~~~~~~~~~~~~~~

The tests are in ``dv/top/mld_top_conv.svh``. Every job runs against the
model with random READY, gaps, reordering and read latency jitter as in the
GEMM tests. The scoreboard finds C of a window job through the dump address
word, which the tests set to the C address while the dump flag is clear.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Jobs
   * - ``top_conv_small``
     - reduced
     - 1x1 convolutions in the four formats (INT8 to INT8, BF16 to BF16, E4M3 to FP32, E5M2 to E5M2), 3x1 with dilation 2 (E4M3), 2x2 stride 2 (E5M2 to FP32) and 1x3 with stride and dilation 2 and asymmetric padding (INT8 to INT32), sizes 30, 34 and 38
   * - ``top_conv_inf_pad``
     - reduced
     - BF16 3x1 convolution with dilation 4 on a 4-row input with 4 rows of padding, +inf weights on tap 0 and -inf on tap 2, which meet only padding. Every output must be finite and exact
   * - ``top_conv_full_int8``, ``top_conv_full_bf16``, ``top_conv_full_fp8``
     - full
     - 3x3 stride 1 and 2, 3x3 dilation 2 and 5x5 with asymmetric padding, sizes 30, 34 and 38. INT8, BF16, and E4M3 with E5M2 together, each run all four geometries
   * - ``top_dw``
     - reduced
     - depthwise 3x3 in the four formats, requantized, FP and raw output, stride 1 and 2
   * - ``top_pool``
     - reduced
     - max and average pooling, 2x2 stride 2 and 3x3 stride 1 with padding, in the four formats
   * - ``top_desc_window``
     - reduced
     - ZERO, KERNEL, STRIDE, DILATION, PADDING, LIMIT, FOOTPRINT and WINDOW (residual region), each followed by a pooling job that runs
   * - ``top_residual``
     - reduced
     - four queued jobs with the residual flag and raw FP32 output (two GEMMs, two depthwise convolutions), so the loads of later jobs overlap the residual reads
   * - ``top_residual_fault``
     - reduced, window stream force
     - the same jobs with bit 20 of lane 3 flipped on the last transfer of every window tile. The run ends when every fetched job has retired or the engine has stopped fatal. No job may store a byte that is neither its old value nor the model's, and a job that was never fetched stores nothing
   * - ``top_dw_lane_fault``, ``top_pool_lane_fault``
     - reduced, window stream force
     - bit 20 of lane 5 held at one for a whole depthwise (BF16) or max pooling (E4M3) job. The job must fail and store no byte of a faulty tile

doc/vpu.rst names no lane output that a testbench could force, so the lane
faults are forced on the window stream ``feed_win_data`` of doc/units.rst.
The force is built only into the testbench variant
``build/top/small_win`` (define ``MLD_TB_WIN_FAULT``), because it names the
stream inside ``mld_top``. A stuck input bit of one lane reaches the check
lane as well, so for pooling, which has no check pixels, only the window
stream parity of doc/conv.rst finds it. The failing lane reaches only ``rcv_fatal_lane`` (doc/rcv.rst),
not a register or the status record, so the tests print the status record
and ``ERR_ADDR`` and do not check a lane number.

Results
~~~~~~~

These runs were made on this branch after the window datapath was merged.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``model_py`` with the window cross-checks
     - passes in about 10 s, the model agrees bit for bit with every direct loop
   * - ``model_dpi``
     - passes
   * - ``top_conv_small``, ``top_conv_inf_pad``, ``top_dw``, ``top_pool``, ``top_desc_window``, ``top_residual``
     - pass, every output byte, status record and tile count equal to the model (about 90 s, 3 s, 160 s, 80 s, 3 s and 7 s)
   * - ``top_dw_lane_fault``
     - passes. The job ends with FATAL (0x140), no tile is released, none of its 16,384 output bytes is written, and the design took 2 plain retries. The status record and ``ERR_ADDR`` hold no lane number, because only mld_rcv's ``rcv_fatal_lane`` carries it
   * - ``top_pool_lane_fault``
     - passes. The window stream parity fails the tile on its run and its retry, and the job ends with FATAL (0x140) with nothing stored
   * - ``top_conv_full_int8``, ``top_conv_full_bf16``, ``top_conv_full_fp8``
     - not run on the merged window datapath, because the full-size build did not finish in time. Before the merge the model accepted every job
   * - ``top_residual_fault``
     - passes. The first depthwise job ends fatal, no descriptor is fetched after the fatal stop, and no byte stored by any job differs from its old value or the model's
   * - GEMM tests on the model with the two-step FP epilogue
     - ``top_smoke_2x2``, ``top_gemm_int8``, ``top_gemm_bf16``, ``top_gemm_fp8``, ``top_nan_a``, ``top_faultmap``, ``top_ring``, ``top_repair``, ``top_bus_errors``, ``top_reset`` and ``top_desc_errors`` pass
