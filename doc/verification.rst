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
at 512 KiB this allows K up to 1280, as doc/cmd.rst gives, because
``ceil(1296/32) * 32 * 2`` is 2624 bytes.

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
     - the recovery decision table case by case: a witness that fails again, passes, or cannot be evaluated, a new column beside two committed ones whose rerun passes, is located again, fails unlocated or is located on another column, one committed and two new columns, a second wide column, plain retries, the attempt limit and the mirror streak; and the own-map witness run of a diagnosis that would narrow the map: its suspect failing again (committed, the tile runs again at ATT 2 and its tail run keeps ATT 2), passing (one transient), with a data exception or unlocated (committed), two suspects with different outcomes, a suspect beside a new column, and an own-map witness run that is itself the third run
   * - ``falsealarm``
     - ``make falsealarm``
     - 100,000 fault-free FP tiles (M_t 30 to 64, K 30 to 96, 32 columns, E4M3, E5M2 and BF16) in the sets (-1,1), (-100,100), cancelling columns, tiny values, all-negative B columns and +-0.5 weights with zero row sums. It fails at one false alarm or more and reports the old rule ``n = b`` beside the specified one
   * - ``falsealarm_rtl``
     - ``make falsealarm-rtl``
     - 100,000 fault-free FP tiles through the reduced design, see the section on false alarms through the design

Top-level tests
---------------

The top-level testbench and its full test list are described in
``dv/top/README.rst``. Every W beat that the engine sends is checked as it is
sent against the expected image, which already holds the model's final
result, so a corrupted or repeated write fails the test even when a later
write would repair it. These tests exercise the model's recovery decisions
through the design.

Every bound checker of the design (``dv/top/mld_top_binds.f``) is compiled
into each top-level build, reduced and full-size, with and without the
window stream force, and in the coverage and random sweep builds, so every
top-level test and random seed runs with the design's own assertions. The
assertions are held off until the first clock edge in reset, before which
the flops keep their random initial values. The forced-fault cases break
some rules on purpose, for example a verdict valid held high without a tile
end. Each such property has an enable bit in its checker, and
``mld_top_saf_force`` clears only the bits that its case breaks and sets
them again at the first clock edge of the reset that ends the case. A
scoped ``$assertoff`` is not used, because Verilator 5.052 then switches off
every assertion. The gate-level top-level run leaves the checkers out,
because they name signals inside the units.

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
   * - ``top_rcv_spare_bit5``
     - both
     - a data column committed, then bit 5 of the spare stuck at 1 after that remap, where the magnitude column's INT check shows the bit on some runs only. The spare is committed with no transient in the model and the design, ``CNT_REPAIRS`` 2, and every output byte is checked as it is written
   * - ``top_repair_columns``
     - both
     - a second permanent column while the first is still stuck (narrowed stripes, bit-exact), a third column (witness run, then fatal, no C byte written), a lane mismatch on every tile end (fatal after the plain retry, no C byte written), the checksum column and the spare, and the spare after a one-column remap
   * - ``top_two_columns``
     - reduced
     - bit 5 of physical column 2 and bit 20 of column 5 stuck at 1 from the first tile of a 96x26x48 INT8 job with an empty map. The first run of tile 0 is located. Excluding both columns would narrow the map, so its witness retry repeats the run on its own map and is located again, both columns are committed, and tile 0 runs a third time on the narrowed map and passes. Any other tile that fails has its verdict before the witness verdict and takes one plain retry. Between the failed verdict and the witness verdict, mld_feed takes at most one new tile (the one already held in the issue register), and only before the witness retry. Both columns are committed, ``CNT_REPAIRS`` 2, ``CNT_TRANSIENT`` 0, ``CNT_RETRIES`` and status word 5 two more than the plain retries, and every element of C is written and bit-exact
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
     - passes with bit-exact results. Four INT8 jobs run with check rows on, off, off and on, each from an idle engine 3,000 cycles after the previous event. With check rows each takes 18,287 cycles from doorbell to interrupt (89.6% of peak), without them 18,115 and 18,123, so checking costs 0.93% (commit ``a2a4d34``). A job rung within about 2,048 cycles of reset also waits for the scratchpad clear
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
     - passes. The job takes 6,574 cycles without the fault. A fault from tile 0 reruns tiles 0 and 1 and costs 1,052 cycles (limit 1,660), a fault from tile 3 costs 652 and one from tile 5 costs 615 (limit 781 each), on commit ``4e9e77a94f0d``. A clean tile takes 681 cycles from its first row to its verdict (779 for tile 0). The spans of the retried tiles grow by 1,056 cycles (tiles 0 and 1) and 761 cycles (tiles 3 and 5), because a retry waits for the next tile's passes already in mld_feed
   * - ``top_transient_cost_full``
     - passes. The job takes 18,287 cycles without the fault and 2,080 more with either fault (limit 2,528, on commit ``4e9e77a94f0d``). The four flipped bits go from 0, 1, 0 and 1, so the changes cancel in the column sum and the first verdict is unlocated. The single flip is located. Each gives one retry and one transient in the model and in ``CNT_RETRIES`` and ``CNT_TRANSIENT``
   * - ``top_rcv_paths``, ``top_rcv_paths_full``
     - pass (31 s and 51 s). At the full size the checksum flip is located on the checksum column and the spare after the remap is located on every early tile. With bit 5 instead of bit 20 on that spare, the full-size job once ended FATAL after one transient, before the own-map witness run. ``top_rcv_spare_bit5_full`` covers that case and passes in 77 s
   * - ``top_conv_full_int8``, ``top_conv_full_bf16``, ``top_conv_full_fp8``
     - pass (119,867, 108,239 and 145,319 cycles, 178 s, 152 s and 208 s, three tests at a time on a loaded machine). ``top_conv_full_bf16`` had never finished, because its third job went FATAL (the last tile has a kernel row that reads only padding, and the weight check row then skipped that pass) and its fourth job then waited up to 4,000,000 cycles on the dead engine. The testbench now stops 20,000 cycles after an unexpected fatal alarm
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
     - passes in about 4 s. Tile 0 failed at cycle 1,290 and its own-map witness run was taken at 1,854, after tile 2, which had been held in the issue register and then failed on the full map. The witness run was located again at 2,514 and tile 0 passed on the narrowed map at 5,068. Tiles 1 and 2 each took a plain retry, so the design counted 4 retries where the model, which runs one tile at a time, counts 2
   * - ``top_reset_recover``
     - passes in about 6 s. The reset came at cycle 2,780, when 1,536 of the 3,072 C bytes (four of the eight tiles) had been stored
   * - ``top_gemm_int8_full``, ``top_gemm_bf16_full``, ``top_gemm_fp8_full``, ``top_nan_a_full``, ``top_faultmap_full``
     - pass
   * - ``model_dpi``
     - passes, about 15 s of which is the C++ build
   * - ``falsealarm``
     - 0 false alarms and 0 data exceptions in 100,000 tiles (about 16,667 per set), with the specified ``n`` and with ``n = b``, on commit ``a2a4d34``. The run takes about 7 minutes
   * - ``falsealarm_rtl``
     - 0 false alarms in 100,926 tiles through the reduced design, see the section on false alarms through the design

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

* A forced fault can hit only bits 5, 20 and 30 of a physical column, because a force needs a constant select.
* The model has no accumulator ECC, element counters, post-processor lane check or store beat counts, so those verdict inputs come only from the RTL tests.
* Bus errors, poison and the watchdog are outside the model. The testbench sets those status codes itself.
* The model injects a lane fault only as a stuck bit on the window stream, held for the whole job. ``top_dw_lane_fault`` compares status words 0, 1, 3 and 4 with the model under the same fault and requires at least one retry, because every tile in flight can take its own plain retry while the model runs tiles one at a time. The pooling and residual fault tests are judged by the job's error and the bytes stored.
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
     - both, window stream force
     - bit 20 of lane 5 held at one for a whole depthwise (BF16) or max pooling (E4M3) job. The job must fail and store no byte of a faulty tile, and ``FAIL_LANE`` and bits 31:24 of status word 3 must give lane 5

doc/vpu.rst names no lane output that a testbench could force, so the lane
faults are forced on the window stream ``feed_win_data`` of doc/units.rst.
The force is built only into the testbench variants ``build/top/small_win``
and ``build/top/full_win`` (define ``MLD_TB_WIN_FAULT``), because it names
the stream inside ``mld_top``. The plain reduced and full-size builds leave
it out, so the other tests run without it. ``make test-full`` builds
``full_win`` after the plain full-size build, one after the other. A stuck
input bit of one lane reaches the check lane as well, so for pooling, which
has no check pixels, only the window stream parity of doc/conv.rst finds it.
The failing lane reaches ``FAIL_LANE`` and word 3 of the status record, and
both tests check it against the forced lane. ``top_dw_lane_fault`` also
compares the whole of word 3 with the model.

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
     - passes. The job ends with FATAL (0x140), no tile is released, none of its 16,384 output bytes is written, and the design took 2 plain retries. ``FAIL_LANE`` reads 0x80000005 and status word 3 is 0x85000000, as the model gives it
   * - ``top_pool_lane_fault``
     - passes. The window stream parity fails the tile on its run and its retry, and the job ends with FATAL (0x140) with nothing stored. ``FAIL_LANE`` reads 0x80000005 and status word 3 is 0x85000000
   * - ``top_dw_lane_fault_full``, ``top_pool_lane_fault_full``
     - pass on commit ``8dd71ae`` (18 s and 7 s). The depthwise job ends with FATAL (0x140) after one plain retry, as the model gives it, with none of its 16,384 output bytes written. The pooling job ends with FATAL with none of its 8,192 bytes written. Both give 0x85000000 in status word 3
   * - ``top_conv_full_int8``, ``top_conv_full_bf16``, ``top_conv_full_fp8``
     - pass in ``make test-full`` on ``0e1483e``
   * - ``top_residual_fault``
     - passes. The first depthwise job ends fatal, no descriptor is fetched after the fatal stop, and no byte stored by any job differs from its old value or the model's
   * - GEMM tests on the model with the two-step FP epilogue
     - ``top_smoke_2x2``, ``top_gemm_int8``, ``top_gemm_bf16``, ``top_gemm_fp8``, ``top_nan_a``, ``top_faultmap``, ``top_ring``, ``top_repair``, ``top_bus_errors``, ``top_reset`` and ``top_desc_errors`` pass

Depthwise row-end checks
------------------------

Every lane of a depthwise tile with check rows closes every output row with
the window-sum identity and the weight check of doc/conv.rst, and the tile
end waits for the verdicts of all its rows. The tests of
``dv/top/mld_top_rcase_dw_walk.svh`` (registered in
``mk/top_rcase_dw_walk.mk``) check that behaviour through the bus ports
against the model, for rows short and long, for faults in the first and the
last lane of a tile, and for a lane that cannot be evaluated beside one that
fails. They judge only what the specification gives, so they hold however
the row-end work is scheduled, including when it is shared among the lanes
and the stream has to wait for it.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Checks
   * - ``top_dw_cost``
     - reduced (``top_dw_cost_full`` at the full size)
     - depthwise 1x1 and 3x3 (padding 1), stride 1, output widths 30, 34 and 38, 6 output rows and ``DCOLS`` channels, INT8 to INT8 and BF16 to BF16. Each layer runs four times from an idle engine (check rows on, off, off, on) from a memory without backpressure, every job bit-exact with an OK status and no retry. The cycles from the doorbell to the completion interrupt are printed per layer in ``FIGURE dw_cost`` lines
   * - ``top_dw_walk_short_int8``, ``top_dw_walk_short_bf16``
     - reduced (``_full`` at the full size)
     - 1x1 kernels with output widths 1, 2, 3, 4 and 7 and 96 output rows, raw and narrow output, so that rows of three to ten beats follow each other within tiles of 7 to 48 rows. Then a whole channel group (four stripes at the reduced size), a tile of five lanes, and two jobs rung together. Every job bit-exact, no retry and no transient
   * - ``top_dw_walk_lane_stuck``
     - both, window stream force (``_full`` at the full size)
     - bit 20 held at one on lane 0 of a BF16 tile, on lane ``DCOLS-1`` of an INT8 tile and on lane 4 of a five-lane BF16 tile, each against the model with the same fault: FATAL, that lane in ``FAIL_LANE`` and in status word 3, no output byte. The same bit on lane 6 of a five-lane tile must change nothing, because only the tile's ``NCOLS`` lanes count
   * - ``top_dw_walk_lane_flip``
     - both, window stream force (``_full`` at the full size)
     - bit 20 flipped on the last transfer of a one-tile job, on lane 0 (BF16) and lane ``DCOLS-1`` (INT8): one plain retry and one transient in the record and in ``CNT_RETRIES`` and ``CNT_TRANSIENT``, no failing lane in word 3, every byte as the model
   * - ``top_dw_walk_lane_pair``
     - both, window stream force (``_full`` at the full size)
     - bits 20 and 21 held at one on lane 0, on lane ``DCOLS-1`` and on lane 4 of a five-lane tile (INT8), and on lanes 0 and ``DCOLS-1`` of BF16 tiles whose faulty channel holds zeros: FATAL with that lane, no output byte, at least one retry
   * - ``top_dw_walk_short_pair``
     - both, window stream force (``_full`` at the full size)
     - the same pair held only on the last output row of a 1x1 job of 96 rows with output widths 1, 3 and 7 (INT8) and 1 and 2 (BF16), on lane 0 or ``DCOLS-1``: the last tile fails once and passes its retry, one transient, every byte as the model
   * - ``top_dw_walk_dexc_stuck``
     - both, window stream force (``_full`` at the full size)
     - BF16 3x3 with a NaN on lane 0 or an infinity on lane ``DCOLS-1`` alone (OK with the model's data exception, no retry), then each beside bit 20 held on the other end lane (against the model), and beside the held pair on the other end lane or on lane 2 with the NaN on lane 5: FATAL with the faulty lane, never the lane of the data exception
   * - ``top_dw_walk_fp_threshold``
     - reduced (``_full`` at the full size)
     - BF16, E4M3 and E5M2 depthwise jobs to FP32 with inputs that cancel between neighbouring pixels in (-100, 100), with weights that cancel as well, and with tiny inputs whose products are subnormal: OK, no retry, no transient and no data exception, every byte as the model. For the BF16 jobs the testbench recomputes both sides of every lane row in FP32 and prints how many differ and the widest gap against the threshold

The held pair is the fault that the stream parity cannot see. An INT8
operand is sign-extended into the upper bits of the wide operand, and a zero
FP operand, a zero window sum and the ones pixel have those bits clear
(doc/units.rst, Internal operand formats), so holding bits 20 and 21 at one
changes either none or both of them on every transfer. Only the identity and
the weight check of the lane can then fail the tile. The force lives in
``mld_top_rcase_dw_walk.svh`` and is bound into the ``small_win`` and
``full_win`` builds only.
The model has no such fault, so these tests build the expected record
themselves: FATAL, the lane in word 3 and ``FAIL_LANE``, no tile released,
and the C bytes unchanged. The pair on the last row ends the job's last
tile, so the retry passes, and a design whose row-end work had not reached
the lane by the tile end would store the corrupted row without a retry.

The flip of mode 2 is released one step after the clock edge that takes the
flipped beat. In Verilator 5.052 a flop written on an edge while one of its
bits is forced keeps that bit's value from before the force once the force
is released, so a beat loaded on that edge keeps the flipped beat's original
bit. The flip of ``top_dw_walk_lane_flip`` therefore uses jobs of one tile,
where no beat follows the last one, and the row pair is held only on the
job's last row.

Cost of check rows
~~~~~~~~~~~~~~~~~~

The specification gives no bound on the cost of check rows for a depthwise
row. doc/feed.rst gives only the wait for the window sums as measured by
``feed_win`` (14 to 38 cycles for INT8 and 20 to 68 for FP at full rate), so ``top_dw_cost`` asserts the
results and prints the figures. A depthwise row with check rows also carries
the window-sum pixel, for FP the absolute-sum pixel, and the ones pixel, each
of ``KH*KW`` taps, and FP taps come every three cycles. The table gives the
figures of commit ``80c3c83`` (the design before the depthwise check was rebuilt) at the reduced size,
measured by ``make test-top_dw_cost``. The two runs of a setting differ by
at most four cycles.

.. list-table::
   :header-rows: 1

   * - Layer
     - Tiles
     - Cycles with check rows
     - Cycles without
     - Extra cycles per output row
   * - INT8 1x1, OW 30
     - 2
     - 1,321
     - 1,296
     - 4.2
   * - INT8 1x1, OW 34
     - 2
     - 1,349
     - 1,296
     - 8.8
   * - INT8 1x1, OW 38
     - 2
     - 1,419
     - 1,365
     - 9.0
   * - INT8 3x3, OW 30
     - 2
     - 2,860
     - 2,615
     - 40.8
   * - INT8 3x3, OW 34
     - 2
     - 3,142
     - 2,898
     - 40.7
   * - INT8 3x3, OW 38
     - 2
     - 3,348
     - 3,103
     - 40.8
   * - BF16 1x1, OW 30
     - 3
     - 1,880
     - 1,820
     - 10.0
   * - BF16 1x1, OW 34
     - 3
     - 1,971
     - 1,916
     - 9.2
   * - BF16 1x1, OW 38
     - 3
     - 2,059
     - 2,012
     - 7.8
   * - BF16 3x3, OW 30
     - 3
     - 6,547
     - 5,946
     - 100.2
   * - BF16 3x3, OW 34
     - 6
     - 7,141
     - 6,542
     - 99.8
   * - BF16 3x3, OW 38
     - 6
     - 7,808.5
     - 7,210
     - 99.8

The 3x3 figures are a little below the check pixels' beats plus the measured
wait (18 + 27 = 45 cycles for INT8, 81 + 27 = 108 for BF16). A 1x1 row costs
less than its check beats and wait together, so in these short jobs part of
that time overlaps other work.

At the full size (32 lanes) each layer is one tile of 6 rows, and a 1x1
INT8 row of output width 30 with its two check beats is exactly 32 beats
long. ``make test-top_dw_cost_full`` gave these figures on the same commit.
The two runs of a setting differ by up to 18 cycles there.

.. list-table::
   :header-rows: 1

   * - Layer
     - Cycles with check rows
     - Cycles without
     - Extra cycles per output row
   * - INT8 1x1, OW 30
     - 1,443
     - 1,384
     - 9.8
   * - INT8 1x1, OW 34
     - 1,597
     - 1,507
     - 15.0
   * - INT8 1x1, OW 38
     - 1,695.5
     - 1,602
     - 15.6
   * - INT8 3x3, OW 30
     - 2,967
     - 2,722
     - 40.8
   * - INT8 3x3, OW 34
     - 3,266
     - 3,022.5
     - 40.6
   * - INT8 3x3, OW 38
     - 3,523
     - 3,285
     - 39.7
   * - BF16 1x1, OW 30
     - 2,071
     - 1,974
     - 16.2
   * - BF16 1x1, OW 34
     - 2,263
     - 2,148
     - 19.2
   * - BF16 1x1, OW 38
     - 2,407
     - 2,306
     - 16.8
   * - BF16 3x3, OW 30
     - 6,931
     - 6,337
     - 99.0
   * - BF16 3x3, OW 34
     - 7,678.5
     - 7,080.5
     - 99.7
   * - BF16 3x3, OW 38
     - 8,425
     - 7,824
     - 100.2

Cost on the rebuilt check
~~~~~~~~~~~~~~~~~~~~~~~~~

The window sums now sit in a register file with one read port, and the row
check of the window checks is one walk over the lanes (doc/feed.rst and
doc/vpu.rst). ``make test-top_dw_cost`` and ``make test-top_dw_cost_full``
were run again on commit ``0e1483e``, which holds that design. The cycles
without check rows are the same as before in every layer at the reduced
size and within the spread of the runs at the full size, so the data rate
of a depthwise layer is unchanged. The check rows cost more per output row,
mostly because the combine of the window sums reads one partial sum per
cycle (four per tap). An INT8 3x3 layer of width 30 takes 3,088 cycles with
check rows against 2,722 without at the full size, 13.4% more, where it was
9.0% more before.

.. list-table::
   :header-rows: 1

   * - Layer
     - Reduced, ``80c3c83``
     - Reduced, ``0e1483e``
     - Full, ``80c3c83``
     - Full, ``0e1483e``
   * - INT8 1x1, OW 30
     - 4.2
     - 5.5
     - 9.8
     - 15.2
   * - INT8 1x1, OW 34
     - 8.8
     - 10.2
     - 15.0
     - 20.3
   * - INT8 1x1, OW 38
     - 9.0
     - 10.3
     - 15.6
     - 20.9
   * - INT8 3x3, OW 30
     - 40.8
     - 56.8
     - 40.8
     - 61.0
   * - INT8 3x3, OW 34
     - 40.7
     - 56.7
     - 40.6
     - 60.8
   * - INT8 3x3, OW 38
     - 40.8
     - 56.8
     - 39.7
     - 59.8
   * - BF16 1x1, OW 30
     - 10.0
     - 14.5
     - 16.2
     - 25.5
   * - BF16 1x1, OW 34
     - 9.2
     - 13.2
     - 19.2
     - 28.5
   * - BF16 1x1, OW 38
     - 7.8
     - 11.8
     - 16.8
     - 26.2
   * - BF16 3x3, OW 30
     - 100.2
     - 111.5
     - 99.0
     - 114.3
   * - BF16 3x3, OW 34
     - 99.8
     - 111.8
     - 99.7
     - 115.0
   * - BF16 3x3, OW 38
     - 99.8
     - 112.1
     - 100.2
     - 115.5

The figures are extra cycles per output row, the mean of two runs with and
two without check rows.

Results
~~~~~~~

These runs were made on commit ``80c3c83`` with the tests added, at the
reduced size unless the name ends in ``_full``.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``top_dw_cost``, ``top_dw_cost_full``
     - pass, figures above (63 s and 168 s)
   * - ``top_dw_walk_short_int8``, ``top_dw_walk_short_bf16``
     - pass. The 96 rows took 2, 2, 6, 3 and 12 tiles (INT8) and 2, 3, 6, 5 and 14 tiles (BF16) for widths 1, 2, 3, 4 and 7
   * - ``top_dw_walk_short_int8_full``, ``top_dw_walk_short_bf16_full``
     - pass, 1, 1, 2, 2 and 3 tiles in both formats
   * - ``top_dw_walk_fp_threshold``, ``top_dw_walk_fp_threshold_full``
     - pass. In the testbench's FP32 recomputation the two sides differ on 138 of 320 BF16 lane rows (591 of 1,280 at the full size), the widest at 0.069 of its threshold (0.063). Only the 1x1 job of tiny inputs and weights has every product below the subnormal range and both sides zero
   * - ``top_dw_walk_lane_stuck``
     - passes. Each stuck lane ends FATAL with word 3 at 0x80000000, 0x87000000 and 0x84000000, and lane 6 of the five-lane tile changes nothing
   * - ``top_dw_walk_lane_flip``
     - passes. Each job completes with one retry and word 3 at 0x00000100. ``FAIL_LANE`` stays 0, as only a fatal lane sets it
   * - ``top_dw_walk_lane_pair``
     - passes. INT8 lanes 0, 7 and 4 and BF16 lanes 0 and 7 end FATAL with their lane after one or two plain retries
   * - ``top_dw_walk_short_pair``
     - passes, one retry and one transient in all five jobs
   * - ``top_dw_walk_dexc_stuck``
     - passes. The NaN and the infinity alone give one data exception each, and every faulty lane is reported, never the lane of the data exception
   * - ``top_dw_walk_lane_stuck_full``
     - passes on commit ``8dd71ae`` (29 s). Lanes 0 and 31 and lane 4 of the five-lane tile end FATAL with word 3 at 0x80000000, 0x9F000000 and 0x84000000, and lane 6 of the five-lane tile changes nothing over 1,620 forced transfers
   * - ``top_dw_walk_lane_flip_full``
     - passes on commit ``8dd71ae`` (12 s). The jobs with lane 0 and lane 31 flipped each complete with one retry and word 3 at 0x00000100
   * - ``top_dw_walk_lane_pair_full``
     - passes on commit ``8dd71ae`` (37 s). INT8 lanes 0, 31 and 4 and BF16 lanes 0 and 31 end FATAL with their lane after one plain retry
   * - ``top_dw_walk_short_pair_full``
     - passes on commit ``8dd71ae`` (41 s), one retry and one transient in all five jobs
   * - ``top_dw_walk_dexc_stuck_full``
     - passes on commit ``8dd71ae`` (66 s). The NaN on lane 0 and the infinity on lane 31 give one data exception each, and the faulty lanes 31, 0, 31, 0 and 2 are reported in word 3
   * - ``top_dw``, ``top_dw_lane_fault``, ``top_pool``, ``top_pool_lane_fault``, ``top_desc_window``, ``top_shadow_window``, ``top_column_window``, ``top_rand_dw_raw_kernel_3x1``, ``top_rand_dw_e4m3_one_row``, ``top_rand_dw_staging_odd_taps``, ``top_rand_dw_staging_align``
     - pass

The FP threshold test fails when no BF16 lane row has sides that differ, so
the threshold is needed in every run, but no row comes within a tenth of it.
The recomputation forms each fused multiply-add in double precision before
its one rounding to FP32, so its figures are a reading and not a check.

Formal proofs
-------------

The proofs run with SymbiYosys on small wrappers in ``formal/`` that
instantiate the RTL at reduced size. ``make proofs`` (or ``make formal``)
runs all of them, and ``make proof-NAME`` runs one. Each result is written
to ``build/formal/NAME``, and ``scripts/formal_summary.py`` reads every
status file. A failed, undecided, errored or timed-out proof, or a missing
status file, fails the target. Every proof stops after 600 s, except the three bounded bitwuzla runs of ``proof-checksum``, ``proof-cse_win_int`` and ``proof-cse_win_fp``, which stop after 1,200 s because they take 340 to 500 s alone and more beside other proofs. The target is
not part of ``make test``, but CI runs it after ``make mutants``, one proof
per core (``PROOF_JOBS``, four by default), the longest first.

Yosys reads immediate assertions and clocked assertions of one expression
only. The alarm rules of mld_saf and the release rule of mld_rcv, which the
bound checkers state as concurrent assertions, therefore have a twin of that
form beside them, and Verilator runs both in the unit tests. The checkers of
the DMA and store planner runs keep the same pair, a concurrent assertion and
its immediate twin. Yosys is given
``FORMAL``, which hides the concurrent assertions it cannot read. The other
properties are written in the wrappers and checkers of ``formal/``. The environment of a proof (a reset in the first cycle, the
rules a unit's neighbours keep) is written as assumptions in ``formal/``,
never in the RTL or the bound checkers.

.. list-table::
   :header-rows: 1

   * - Make target
     - Unit and size
     - Property
     - Engine, depth
     - Time
     - Result
   * - ``make proof-secded``
     - mld_secded_enc, mld_secded_dec
     - for every data word, no error decodes clean, every single flip of the 39 code bits is corrected, every pair of distinct flips is flagged uncorrectable and not corrected
     - smtbmc bitwuzla, combinational
     - 9 s
     - proved
   * - ``make proof-crc``
     - mld_cmd_fetch
     - the CRC step equals a bytewise zlib CRC-32 (reflected 0xEDB88320) for every state and word, the running CRC equals the reference from 0xFFFFFFFF over the folded words, and ``fet_crc_ok`` compares its complement with word 31
     - smtbmc bitwuzla, k-induction 4
     - 19 s
     - proved
   * - ``make proof-saf_alarm``
     - mld_saf, ROWS 8, DCOLS 8, 64 KiB, every input free
     - both alarm pairs complementary outside reset, both alarms and the first cause held until reset
     - smtbmc bitwuzla, k-induction 5
     - 4 s
     - proved
   * - ``make proof-remap3``, ``make proof-remap8``
     - mld_rcv_map and mld_pea, DCOLS 3 (the smallest mld_pea allows) and DCOLS 8, ROWS 1
     - for every exclusion mask of up to two columns, the spare included: excluded columns are off, every enabled logical column sits on exactly one healthy column in ascending order with the right role, column ``DCOLS-1`` is dropped on a narrowed map, the mirror appears only on a clean map, every array column loads the weight of the logical column its select names, and every output lane select points to the column that computed its lane. Three or more excluded columns give ``map_bad``
     - smtbmc bitwuzla, k-induction 6
     - 7 s, 18 s
     - proved
   * - ``make proof-rcv_release``
     - mld_rcv, DCOLS 8, 64 KiB
     - a release handshake names the tile of the slot's last issued run, after a verdict of pass or data exception (a window tile needs none) and a tile end with a clean lane, accumulator and poison flag and the expected write count. The twin of the bound release rule and the column placement of every issue hold as well
     - smtbmc bitwuzla, k-induction 6
     - 38 s
     - proved
   * - ``make proof-rcv_release_cover``
     - as ``proof-rcv_release``
     - a release handshake of an array tile and of a window tile
     - smtbmc bitwuzla, cover 12
     - 109 s
     - both reached in step 9
   * - ``make proof-dma_release``
     - mld_dma, 64 KiB, AW 40
     - a W beat of a store is on the port only while a store transfer taken on ``cmd_xf`` is open, and a status beat only while a status write is open. No store or status completion comes with none open, and no write ID is reused before its response
     - abc bmc3, bounded 24 cycles
     - 283 s
     - no failure within 24 cycles, not a proof
   * - ``make proof-dma_release_cover``
     - as ``proof-dma_release``
     - a store beat and a status beat accepted on the W channel, and the last beat of a second store burst
     - smtbmc yices, cover 24
     - 162 s
     - status beat reached in step 4, store beat in step 18, last beat of the second store burst in step 19
   * - ``make proof-dma_ids``
     - mld_dma, 64 KiB, AW 40
     - no write ID is reused before its response. The free list of mld_dma_aw is the complement of the pending IDs of mld_dma_b, and every open ID and the ID on the AW channel is pending
     - smtbmc yices, k-induction 2
     - 4 s
     - proved
   * - ``make proof-dma_ids_cover``
     - as ``proof-dma_ids``
     - a write ID taken again after its response
     - smtbmc yices, cover 24
     - 5 s
     - reached in step 6
   * - ``make proof-dma_slots``
     - mld_dma, 64 KiB, AW 40
     - the open burst count of every store slot of mld_dma_slots equals the bursts of that slot held in mld_dma_stage (the current burst and the pending and staged records), waiting for their B response in mld_dma_b or answered in the last cycle. A slot that holds a burst, or whose burst generator runs, stays in use, so it cannot retire
     - smtbmc bitwuzla, k-induction 2
     - 39 s
     - proved
   * - ``make proof-dma_slots_cover``
     - as ``proof-dma_slots``
     - a store burst waiting for its B response
     - smtbmc yices, cover 20
     - 43 s
     - reached in step 17
   * - ``make proof-store_release``
     - mld_cmd_plan_store, two tags of four staging entries
     - a store transfer put on ``cmd_xf`` names a staging entry whose tile was released after its issue, and each store part (image 0, image 1, dump) is sent once per release. A transfer on ``cmd_xf`` holds until it is taken
     - smtbmc bitwuzla, k-induction 4
     - 7 s
     - proved
   * - ``make proof-store_release_cover``
     - as ``proof-store_release``
     - a store of each part after its release
     - smtbmc bitwuzla, cover 8
     - 28 s
     - image 0 reached in step 5, image 1 and dump in step 6
   * - ``make proof-chk_row``
     - mld_chk_row, DCOLS 3
     - every INT row whose checksum lane equals the sum of its data lanes modulo 2^32 is evaluated and passes its row check
     - smtbmc bitwuzla, k-induction 16
     - 33 s
     - proved
   * - ``make proof-chk_lane``
     - mld_chk_lane with two mld_chk_walk of one column each (one per snapshot bank), INT tiles of one to 256 data rows
     - every INT tile whose digit rows recombine to the sum of its data rows modulo 2^32 and whose weight check rows equal ``lane_wsum`` and ``lane_wabs`` gives one result from the walk of its bank 11 cycles after its last row, with the column check and both weight checks evaluated and passed
     - smtbmc bitwuzla, k-induction 3
     - 51 s
     - proved
   * - ``make proof-chk_lane_cover``
     - as ``proof-chk_lane``
     - the result of a second tile
     - smtbmc yices, cover 24
     - 13 s
     - reached in step 23
   * - ``make proof-checksum``
     - mld_pea, ROWS 1, DCOLS 3, two data rows
     - in INT mode every data and checksum column result of the data, digit and weight check rows equals the exact INT32 sum of products of the INT8 inputs, with the checksum weights and digit rows formed as doc/numerics.rst describes
     - smtbmc bitwuzla, bounded 20 cycles, which covers the one cycle that compares the results
     - 304 s
     - proved for the tile schedule of the wrapper
   * - ``make proof-cse_rows``
     - mld_cse, ROWS 2, DCOLS 4, INT8 passes of one to 256 data rows, weight and window paths idle
     - from the cycle after the last data row of a pass with check rows until the next pass starts, ``cse_chk_valid`` is set and in every lane ``256 * r1 + r0`` of the digit rows equals the exact sum of the lane's unskipped data elements, DIG2 and MAG are zero, the ones row is 1, and each row carries the skip bit exactly when the lane had no unskipped element
     - smtbmc bitwuzla, k-induction 3
     - 6 s
     - proved
   * - ``make proof-cse_rows_cover``
     - as ``proof-cse_rows``
     - the check rows of a second pass of three data rows
     - smtbmc bitwuzla, cover 8
     - 4 s
     - reached in step 6
   * - ``make proof-cse_win_int``
     - mld_cse_win, DCOLS 1, INT8 rows of one or two taps and one to five pixels, the stream waiting in any cycle
     - every window sum that the stream reads while ``cse_win_ready`` is high equals the wrapper's plain 16-bit sum of the lane's unskipped elements at that tap
     - smtbmc bitwuzla, bounded 24 cycles
     - 192 s
     - no failure within 24 cycles, not a proof
   * - ``make proof-cse_win_int_cover``
     - as ``proof-cse_win_int``
     - the last sum of a row read, of a two-tap row and of a five-pixel row, and the first beat of the next row
     - smtbmc bitwuzla, cover 40
     - 9 s
     - reached in steps 17, 22, 21 and 18
   * - ``make proof-cse_win_fp``
     - as ``proof-cse_win_int`` with FP rows, FP32 adder replaced by a stand-in function
     - every plain and absolute window sum that the stream reads equals the wrapper's sum formed with the same function in the order and rounding modes of doc/feed.rst
     - smtbmc bitwuzla, bounded 27 cycles
     - 272 s
     - no failure within 27 cycles, not a proof
   * - ``make proof-cse_win_fp_cover``
     - as ``proof-cse_win_fp``
     - the last sum of a row read, of a two-tap row and of a five-pixel row, and the first beat of the next row
     - smtbmc bitwuzla, cover 40
     - 16 s
     - reached in steps 24, 34, 32 and 26
   * - ``equiv-cse_win`` (retired)
     - mld_cse_win, DCOLS 2, against commit ``ae953b6cf12d``
     - after a common reset, every output and every net of the same name in both copies is equal in every cycle, for any input sequence
     - smtbmc bitwuzla, k-induction 2
     - 513 s
     - proved on the window sums in flops, and removed when they moved into the register file
   * - ``equiv-cse`` (retired)
     - mld_cse without its window sums, ROWS 2, DCOLS 4, against commit ``0d50f8ace339``
     - after a common reset, every output and every net of the same name in both copies is equal in every cycle, for any input sequence
     - smtbmc bitwuzla, k-induction 2
     - 1,190 s
     - proved on commit ``fc2f3e8d9c58``, and removed with the window sums in the register file
   * - ``make proof-spm_clients``
     - mld_spm, 64 KiB, RAM read data free
     - every client waits at most its bound of doc/spm.rst when it holds its request until it is taken
     - abc pdr
     - 117 s
     - proved
   * - ``make proof-spm_scrub``
     - mld_spm, 64 KiB, RAM read data free
     - two scrubber accesses are never more than 16 cycles apart, and no client is granted a bank the scrubber takes
     - abc pdr
     - 177 s
     - proved

The times are wall-clock times on a shared machine. Those of the scratchpad,
release, store, checker, lane, checksum encoder and DMA runs come from their
own targets, and the others from one ``make proofs`` run.

The checksum wrapper runs one tile on a fixed schedule, so the bounded run
covers every INT8 input and the only cycle in which results are compared. Its
reference multiplies magnitudes and applies the sign, so that the solver
meets multipliers of the same shape as the PEs. Earlier runs that compared
the row and column sums directly, or the results against a plain 32-bit
signed product, did not finish (the first reached the 600 s limit, the second
was stopped after five minutes). The identity itself (the row
sum of the data lanes equal to the checksum lane, and the column sum of the
data rows equal to ``256 * r1 + r0``) follows from the exact products by the
distributive law modulo 2^32. mld_feed, mld_cse, mld_acc and mld_chk are not
part of this proof, and ROWS 1 leaves out the partial sum passed between PEs.

``proof-cse_rows`` covers the digit rows that mld_cse forms for the array. It
runs at DCOLS 4, the smallest mld_cse allows, because its weight sums are four
interleaved chains of ``DCOLS/4`` columns. ROWS 2 is used rather than 1 so
that two lanes, each with its own copy of the pass format, are checked side
by side. The wrapper gives INT8 passes only, frames each pass with its first
and last data row as mld_feed does, and keeps its own exact 32-bit sum of every
lane. The induction closes with invariants that hold each lane's 16-bit sum
in mld_cse equal to the low half of the wrapper's sum, which stays within
``-128`` to ``127`` times the row count. With passes of up to 256 rows, the
largest ``MROWS``, the 16-bit sums cannot wrap, and a wrapper that allows 300
rows fails the induction. FP passes, the weight sums (``cse_wide``,
``cse_wsum``) and the window sums are not part of this proof, and mld_feed
is in no proof.

``equiv-cse_win`` compared mld_cse_win with its form before the add selects
were registered in the lanes, at DCOLS 2, and passed on the window sums in
flops (513 s of wall-clock time, commit ``ae953b6cf12d`` as gold). The
target and its scripts were removed when the window sums moved into a
register file with one adder per lane. That design takes FP data beats at
most every second cycle, gates data beats with ``cse_win_ready`` and waits
longer at the end of a row, so its ports differ in timing from every
earlier form and no port-level proof against one can hold. The window sums
now rest on ``test-feed_win``, which compares every window sum pixel with
the Python model in the reduced and full-size builds with the bound
assertions of mld_cse_win_chk, on the depthwise tests of the top-level
testbench and on the bounded runs of ``proof-cse_win_int`` and
``proof-cse_win_fp`` below. Three changes planted by hand in a copy of the
work tree fail ``test-feed_win``: a combine that starts three cycles after
the last FP data beat instead of six (``a_read_after_write``), FP data beats
taken in every cycle (``a_one_read``), and a final sum handed to the stream
for any tap (wrong absolute window sums against the model).

``proof-cse_win_int`` and ``proof-cse_win_fp`` drive mld_cse_win at DCOLS 1
from ``formal/cse_win_top.sv``. The wrapper sends each row as mld_feed_win
does: every pixel as its taps in ascending order, with the phase, fresh and
last flags of its own pixel count, and a data beat only while
``cse_win_ready`` is high. It then reads the sums tap by tap, plain before
absolute, each once ``cse_win_ready`` is high, and starts the next row only
after the last of them. A free input can hold back any beat or read, so the
stream may wait in any cycle. Kernels have one or two taps and rows one to
five pixels, so the fifth pixel adds to the partial sum of phase 0 a second
time. Every sum read must equal the wrapper's value in every field that the
wide operand defines (the NaN and infinity flags alone for a special FP
value).

For INT8 the wrapper keeps one 16-bit sum per lane and tap and adds each
unskipped element to it, so the four partial sums and their combine are
compared with a plain sum. The design keeps its own mld_cse_fadd, through
which the INT8 sums pass on their bypass.

For FP the wrapper does not model FP32 arithmetic. The run reads
``formal/cse_win_fadd.sv`` in place of mld_cse_fadd, a stand-in with the
same three-cycle pipeline, tag and bypass whose result mixes both operands
and the rounding mode (``cse_win_pkg::mix``). The function is neither
commutative nor associative and +0 is not its neutral element, so a sum
formed in another order, grouping or rounding mode gives another value. The
wrapper applies the same function in the order that doc/feed.rst states.
Each of the four partial sums of a tap starts from +0 at its first pixel and
adds its terms in pixel order, rounding to nearest even for ``S`` and
toward +infinity on ``|x|`` for ``A``. A skipped lane adds nothing, and the
final sum is ``(S0 + S1) + (S2 + S3)`` with an unreached partial sum as +0.
The run therefore checks the operands, order and rounding mode of every add,
and not the arithmetic of mld_cse_fadd (``test-feed_fadd``) nor the term
conversion of mld_cse_n2f, which both sides share.

Both runs are bounded, not proofs. The cover runs give the first cycle in
which the last sum of a row can be read. For INT8 that is cycle 17 for a row
of one pixel and one tap, 21 for a row of five pixels and 22 for a row of two
taps, so the 24 cycles of ``proof-cse_win_int`` reach every row of one tap
and rows of two taps of one pixel. For FP it is cycle 24 for a row of one
pixel and one tap, 32 for five pixels and 34 for two taps, so the 27 cycles
of ``proof-cse_win_fp`` reach only rows of one tap and one or two pixels. The
FP run therefore does not reach a partial sum added to a second time, a
second tap, or the read-out of a second row. Each added cycle took one to
three minutes on the shared machine, and 28 cycles took 454 s, too close to
the limit of 600 s. Rows of three or more taps, DCOLS above 1, FP and INT8
rows in one run, and the bound assertions of mld_cse_win_chk are not part of
these runs. The runs check only sums that are read, so a design that never
raised ``cse_win_ready`` after a row would pass them. The cover runs show
that it does.

A k-induction did not close. Its wrapper also kept the expected word of
every store entry and checked every store write, and it failed on states
whose combine pipeline disagrees with the combine counters. The schedule
invariants that would rule them out were not written. A bounded run of that
wrapper needed 80 s to reach cycle 10, and a first bounded run of the
read-out check alone at DCOLS 2, with the wrapper's arrays kept as memories,
did not pass cycle 22 within 600 s.

Two changes planted by hand in a copy of ``mld_cse_win.v`` fail these runs
at the read-out assertion. With every partial sum added in the combine,
whether or not a pixel of the row reached it, ``proof-cse_win_int`` fails in
cycle 16. With every combine add rounded toward +infinity,
``proof-cse_win_fp`` fails in cycle 19 on a plain sum.

The shared adder of a window sum lane chooses its rounding for each add
through the new ``ROUND_BY_TAG`` parameter of mld_cse_fadd. Every other user
keeps it at 0. A Yosys run outside the make targets (``equiv_make``,
``equiv_simple -seq 2``, ``equiv_induct``) proves mld_cse_fadd with
``ROUND_BY_TAG`` 0 equal to its form on commit ``80c3c83`` for ``ROUND_UP``
0 and 1 at ``TAG_W`` 6 (646 pairs each), and both forms map to the same
cells (1,684 and 1,666) with the script of ``make synth-<block>``.

On the RTL of ``be77b5a``, ``make lint``, ``make elab``, ``test-feed_win``,
``test-feed_fadd``, ``test-feed_unit``, ``top_dw``, ``top_dw_lane_fault``,
``top_pool``, ``top_saf_force``, ``top_rand_dw_e4m3_one_row``,
``top_rand_dw_raw_kernel_3x1``, ``top_rand_dw_staging_odd_taps`` and
``top_rand_dw_staging_align`` pass. The full regression, the random sweeps
and the full-size top-level tests were not run on it.

``equiv-cse`` compared mld_cse with its form before the tap index of the
per-tile weight sums was registered in the data columns. Each data column now
takes its own copy of ``dl0_index``, loaded from the index of the next cycle,
so the column blocks see the index in the same cycle as before.
Its script, removed with the target, took every module of mld_cse and mld_fifo
from commit ``0d50f8ace339`` under new names and pairs the flattened copies
by net name, as ``equiv-cse_win`` did. At ROWS 2 and DCOLS 4, the smallest
size mld_cse allows, there are 1,101 pairs, among them every output, the
index input of every column block, the tap and output index registers and
the partial sums and adder pipelines of every accumulator. The window sums
are removed from both copies, and the script refuses to run when
``mld_cse_win.v`` or ``mld_cse_win_lane.v`` differs from the gold commit.
Both copies are reset in the first step, storage without a reset starts at
zero in both, and the inputs are free. The run on commit ``fc2f3e8d9c58``
passed the base case and the induction of depth 2 in 1,190 s of wall-clock
time for 179 s of processor time, on a machine short of memory. No change
was planted by hand to show that this proof can fail.

The make target was removed when the window sums moved into the register
file, because from then on the script refused to run, as both the window
sums and ``rtl/include`` differ from the gold commit. ``mld_cse.v`` has not changed
since ``fc2f3e8d9c58``, and the one change to mld_cse_fadd, the
``ROUND_BY_TAG`` parameter, is covered by the Yosys run above. The window
sums are covered by ``proof-cse_win_int`` and ``proof-cse_win_fp`` instead.
A later change to the mld_cse shell needs a new equivalence run against a
gold commit that shares the present headers.

On the RTL of ``fc2f3e8d9c58``, ``make lint``, ``make elab``,
``test-feed_unit``, ``test-feed_win``, ``test-feed_fadd``, ``test-feed_full``,
``proof-cse_rows``, ``proof-cse_rows_cover``, ``top_smoke_2x2``,
``top_gemm_bf16``, ``top_gemm_fp8`` (both with check rows, as every job that
leaves ``check_off`` clear) and ``top_dw`` pass. No row of
``dv/mutants/mutants.tsv`` lies on a changed line, so no row left the table.
M25, the only row in ``mld_cse.v``, moved by 17 lines,
and ``scripts/mutants_run.py M25`` finds it there and reports it killed by
``feed_unit``.

The first runs of the scratchpad proofs found two faults, both since fixed
in the RTL (doc/spm.rst gives the rules now kept). Feed weights could wait 12
cycles against the bound of nine, because mld_dma, vpu write and vpu read,
each granted early while feed weights waited, asked again, became urgent and
passed feed weights a second time. The scrubber could be 17 cycles between
accesses, when a client wrote every corrected lane of a pending write-back in
the 16th cycle. Both proofs pass with the figures of doc/spm.rst.

The ``rcv_release`` proof closes by induction with invariants in
``formal/rcv_release_chk.sv`` that tie the slot table of mld_rcv to the results
seen at its ports. They cover the state of each slot, the run that waits in
the issue register, the verdict, tile end and count flags of a run the array
has taken, and the tile on the release register. They hold until the unit
goes fatal, which stops every release. The environment assumes that each
verdict, tile end and tile count belongs to a run in flight and comes once,
and that the fault map is written only with no tile in the engine.

An earlier form of the proof also kept ``cmd_fmap_we`` low in the first two
cycles after reset, because without that rule it failed at step 3. A fault
map of all ones written in the first cycle was in ``fmap_q`` in the second,
where mld_rcv_map still showed the reset value of ``count_excl_q`` (all ones)
as ``map_excl`` beside a ``total`` of 0, so the map looked current and good
and a tile issued with every column off. ``total`` now resets to 3, which
agrees with the all-ones exclusion count, and the proof passes without the
rule.

mld_dma has no release port. mld_cmd_plan_store turns a release from mld_rcv
into a store transfer on ``cmd_xf``, so the store side of the release rule
on mld_dma is that no W beat of a store leaves unless a store transfer it
was given is still open. ``proof-dma_release`` checks this with the status
writes counted apart (mld_dma_w marks a status beat). The environment answers
every scratchpad read exactly three cycles after it was taken, and gives a B
response only to an open write ID after the last W beat of its burst.

The ``dma_release`` run is bounded. A k-induction run with smtbmc fails its
step at once, with yices at depth 4 in a few seconds, from states that no
trace from reset reaches. The first such state has the open store count of
the checker at its 4-bit limit. That limit can also be reached from reset,
because a store transfer that a stopped tag drops, or that retires silently,
is never answered on ``dma_xf_done`` (doc/dma.rst), so the checker count
does not fall for it and its overflow assertion holds only for bounded
runs. With that assertion left out, the next state has the open status
count of the checker at its 2-bit limit, so a refused status write wraps it
to zero and its answer then fails the completion check.
An earlier k-induction run to depth 24 with bitwuzla stayed undecided at
600 s, and an abc pdr run found no invariant in 600 s.

Two parts of the argument are proved without a bound. ``proof-dma_ids``
shows the write ID rule with only one environment rule (a B response names
an open ID), and ``proof-dma_slots`` shows that no store slot retires while
a burst of it is staged or waits for its B response. Its environment answers
every scratchpad read three cycles after it was taken, as in
``proof-dma_release``, and gives a B response only to an open ID, at any time
after the AW handshake. Both close by induction with invariants that are
asserted beside them. In ``proof-dma_slots``, ``formal/fifo_ptr_chk.sv`` is
bound to every mld_fifo and holds its write pointer ``count`` entries ahead of
its read pointer, and further invariants tie the read tags in flight to the
environment's reads and their last-beat tags to the pending records of
mld_dma_stage. What is still open is the step from the W port to
the slot. A store beat on the W port must be shown to belong to a write ID
that is still pending, which needs the jobs queued in mld_dma_w tied to the
write IDs in allocation order and the B response rule tied to that order,
and the open store count of the checker must count the silent ends. Those
invariants are not written, so the rule on the W port stays bounded.

The cover run shows the last beat of a second store burst in step 19, so
the 24 cycles of the bounded run hold two whole store bursts and the four
cycles after them. No store beat leaves before step 18, so those two bursts
are of one beat each. A burst of 16 beats is staged whole before its first
beat leaves, so two such bursts need more than 40 cycles, which is out of
reach of a run under 600 s. abc bmc3 checks 25 cycles in about 170 s and 26
cycles in about 430 s on a lightly loaded machine, against 260 s for 22
cycles and 573 s for 24 with smtbmc and bitwuzla. With the machine loaded
about three times over, 25 cycles did not finish in 600 s and 24 took
283 s, so the run stops at 24.

``proof-store_release`` covers the step before. The checker in
``formal/store_release_chk.sv`` records, per staging entry (tag and index),
the tile issued on ``go_tile``, the release that names the entry and the
store parts sent since. A release names the entry given by the low bits of
``rcv_rel_id`` masked with ``rg_t_smask``, as in mld_cmd_plan_store. The
environment issues a tile only into an entry with ``en_ok`` and ``it_active``
set, which is the rule of mld_cmd_plan_issue, and gives only loads on
``ld_xf``. The induction closes with two invariants, asserted beside the
property: an entry in ``MLD_EN_WAIT`` holds an issued tile not yet released,
and an entry in ``MLD_EN_STORE`` holds a released tile none of whose pending
parts was sent. With ``proof-rcv_release`` this carries the release rule from
the verdict to the store transfer. Only the last step, from the transfer to
the W beats of mld_dma, is bounded.

The checker proofs run on the two units of mld_chk that make its INT
decisions. Each is given only fault-free rows, in the form mld_chk gives
them. A row for mld_chk_row has any data lanes and a checksum lane equal to
their sum modulo 2^32. A tile for mld_chk_lane has its data rows in row
order, then its four check rows in any order, with ``lane_take_next`` a cycle
ahead of the last row, and a tile can follow the last one at once. The
data values are free. The
digit rows hold any pair whose recombination ``256 * r1 + r0`` equals the sum
of the data rows modulo 2^32, and the weight check rows equal the tile's
``lane_wsum`` and ``lane_wabs``. Every fault-free INT tile is one of these
cases, because ``proof-checksum`` shows exact INT32 products in the array
(at ROWS 1) and both identities then follow by the distributive law.

mld_chk_row is proved at DCOLS 3, the smallest array that mld_pea allows,
so no smaller configuration of mld_chk exists. Each lane then joins its chain
at the first step, and the delay lines of wider arrays are not part of the
proof. mld_chk_lane has no parameters, and its size is set by the tile. The
lane proof walks each snapshot bank as an array of one column
(``PCOLS = 1``), so the one-hot select, the AND-OR pick of a snapshot and the
result vector are proved only at that width, and the walk over 35 or 11
columns is covered by the unit tests and the bound assertions of
``rtl/chk/mld_chk_bind.sv``, which runs in every top-level test.

The lane proof closes by induction with invariants in
``formal/chk_lane_top.sv``, asserted beside the property. The wrapper follows
every data row through the three adder stages of the lane. The invariants tie
the lane's four partial sums and their used flags to the sums of the wrapper,
with at most one row of each partial sum in flight, and the digit and weight
check registers to the check rows given. They also tie the snapshot enables
of each bank to the tile ends that take the bank, the snapshot bank read by
the walk and the input registers of the tile-end unit to the tile that ended
(its partial sums add up to the recombined digits, and its weight check rows
equal its weight sums), and the walk select and the valid bits of the unit's
side pipeline and column comparator to the cycles since the last row of a
tile of the same bank. A copy with the INT weight check of the tile-end unit
inverted fails the induction. Tiles have up to 256 data rows, the largest ``MROWS``, so every
partial sum and its wrap after row 3 are covered. With the earlier proof of
a lane that held its own tile-end pipeline, a wrapper in which the weight
check row was left free failed the induction, and without the invariants an
induction run to depth 14 failed, from lane partial sums that the wrapper
never gave. Neither was repeated on the present structure. The role map, the weight sum selection and the lane gathering of
mld_chk are not part of these proofs.

The store staging beats of mld_dma_stage now sit in two banks of
``mld_ram_sp`` (doc/dma.rst), so the six DMA proof files read
``rtl/common/mld_ram_sp.v`` as well, where the banks are plain arrays. On
commit ``4891269`` every DMA and store planner proof and cover passed again
with the results of the table: ``proof-dma_ids`` in 3 s,
``proof-dma_ids_cover`` in 5 s, ``proof-dma_slots`` in 26 s,
``proof-dma_slots_cover`` in 34 s, ``proof-dma_release`` (24 cycles) in
100 s, ``proof-dma_release_cover`` in 493 s with its covers in steps 4, 18
and 19, ``proof-store_release`` in 8 s and ``proof-store_release_cover`` in
19 s, two at a time on the shared machine. An earlier run of the same proofs
while the machine was out of memory timed out on four of them
(``proof-store_release`` among them, which does not include mld_dma) and
left two without a result.

The W channel sends or discards a store beat only while the flop queue in
front of it holds one, so it cannot pop an empty staging buffer. That rule
and the bank rules are still asserted in ``dv/dma/mld_dma_chk.sv`` and hold
in ``make test-dma_unit``, but no proof states them. Before the W channel
waited for the queue, random seeds 6416 and 6437 popped the empty queue
after a pooling job, and every later store of the run was shifted by one
beat until the next reset. ``top_rand_staging_lag_pool`` reproduces that
case. Without the wait, its W channel pops the empty queue in its 15th job,
and that job and every later one differ from the model. In a run by hand with counters added to a copy of
mld_dma_stage, that test filled all 32 beats of the buffer, wrote 2,397
beats straight into a bank and 1,949 through the hold register, and passed
196 beats around the banks.

Planted test bugs
-----------------

The planted test bugs show that each unit test fails when the RTL it checks
is wrong. Each row of ``dv/mutants/mutants.tsv`` changes RTL lines and names
the test that must catch it. A drawn row changes one line by one operator. A
row chosen by hand may change a line more, and M56 changes three lines, which
the table holds as three lines with the same id. ``make mutants`` copies the
tree for each row, changes the lines in the copy, builds and runs the test
there, and deletes the copy, so the design is never changed.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - killed
     - the test fails on the changed copy. A build error is no kill, and neither is the 600 s wall-clock limit of a row. The cycle watchdog of a testbench is a kill
   * - proven equivalent
     - the test passes, the row is listed in ``dv/mutants/equivalent.tsv``, and its proof passes in the same run
   * - waived or listed survivor
     - the row is neither killed nor proven, and it is listed as ``mutant:ID`` in the known issues of the README with its reason. At most two rows of the whole table may be waived
   * - other
     - anything else (a survivor that is not listed, a failed proof, a build error, a time-out or a line that is gone), which fails the target

Every run ends with one line that gives the number of rows and the count of
each result, also when the run fails. Set ``MUTANT_WORKERS`` to the number of
rows run at a time, and name rows to run only those
(``python3 scripts/mutants_run.py M10 M24``). With ``--test NAME`` the named
rows run against another test than their own, which you can use to see what a
top-level test catches. Such a run does not count toward the table, and
``MUTANT_LIMIT`` can raise its wall-clock limit above 600 s for a top-level
build. The test log of every row is kept as
``build/mutants/logs/<row>-<test>.log``.

Drawing the rows
~~~~~~~~~~~~~~~~

The rows were drawn by ``scripts/mutants_draw.py`` with ``shuf`` and the fixed
random source ``dv/mutants/seed.txt``. The first draw took 15 lines from the
control units (mld_cmd, mld_rcv, mld_saf, mld_dma) and 15 from the datapath
units (M01 to M30). The second draw (M31 to M42) took lines from named groups
of files on the tree of its commit:

.. code-block:: none

   python3 scripts/mutants_draw.py window:3 vpu_window:3 vpu_parity:1 shadow:1 duplicate:2 strobe:2

The groups are the window stream and window sum modules, the depthwise and
pooling modules of mld_vpu, the window stream parity, the mld_saf shadow
modules, every line that forms a duplicated valid, and the strobe lines of
the DMA write path. Each group is drawn with its own ``shuf`` call, in the
order given, from the lines not already in the table.

The operator of a row is the first entry of the script's fixed list that
applies to the right-hand side of the line. Later draws only add rows. A row
leaves the table only if its line is gone or the changed copy does not build.
When a file is split or a signal on a drawn line is renamed, the row keeps
its id and follows its statement with the same operator change.

History of the table
~~~~~~~~~~~~~~~~~~~~

Four rows have left the table, because their lines are gone. M22 changed the
index of the magnitude row word that the dump captured at the start of a
dump. The dump now captures each column as the tile-end walk checks it, with
one index for both words. M32 cleared instead of set the seen flag of a
partial sum in mld_cse_win.v, on the next state ``seen_d`` that it had
followed from the register ``seen_q``. Since the partial sums moved into a
register file, the flags are set in ``seen_q`` again from the phase of the
beat as it is taken, and no line forms ``seen_d``.
``python3 scripts/mutants_run.py M32`` reported the line as gone on commit
``eb066ff``. M34 (reset value of ``upd_nf``) and M36 (loop bound of
the partial sum copy) left it when the row-end work of the depthwise window
checks moved from mld_vpu_wchk into the shared walk (doc/vpu.rst, Depthwise
checks). ``upd_nf`` is now a data pipeline without a reset, and the copy loop
is gone, so neither line remains. Their earlier results are kept in the
tables below. No row has had its operator or its operand changed. The
rows below moved with their statements. Each of them still
holds its first fault on the line that now does the same job.

.. list-table::
   :header-rows: 1

   * - Row
     - Drawn on
     - Now on
     - Listed as a survivor when it moved
   * - M02, M04, M14
     - ``mld_cmd_plan.v``
     - ``mld_cmd_plan_region.v`` and ``mld_cmd_plan_store.v``
     - no
   * - M05, M08
     - ``mld_cmd_plan.v``
     - ``mld_cmd_plan_load.v`` and ``mld_cmd_plan_issue.v``
     - yes, both
   * - M23, M28
     - ``mld_vpu.v`` and ``mld_vpu_lane.v``
     - ``mld_vpu_wr.v`` and ``mld_vpu_lane.vh``
     - no
   * - M24
     - ``mld_vpu.v``
     - ``mld_vpu_rchk.v``
     - yes
   * - M12
     - ``mld_dma.v``
     - ``mld_dma_slots.v``
     - no
   * - M10
     - ``mld_rcv.v``
     - ``mld_rcv_dec.v``
     - no
   * - M25
     - ``mld_cse.v``
     - the same file, after the encoder's FP datapaths moved out
     - no

The old text of M02, M05, M10 and M14 follows renamed signals. M05 now spans
two lines, and the row holds the first of them, which carries the reference
count test that the row changes. The condition of M14 gained ``rg_pool``
with an ``||``, which a new draw would change first, and the row keeps its
first fault on the constant. Other rows changed only their line numbers,
because the runner finds a line by its text near the recorded number.

When the read data queues of mld_feed moved into ``mld_fifo_ram``, one line
changed in each of ``mld_feed_row.v``, ``mld_feed_wld.v`` and
``mld_feed_win.v`` (the module of ``u_data``), and ``mld_fifo.v`` did not
change. No row is drawn on those lines, so no row left the table or moved.
The rows in those files (M18, M31 and M43) keep their lines and line numbers.
When the window sums moved into a register file, the stream register stage
of mld_feed_win.v gained two lines, so that the data beats of a tile with
check rows also wait for ``cse_win_ready``. M31 and M43 keep their lines, which now sit two lines
lower (316 and 281). On commit ``87c3203`` the rows on the window stream
(``python3 scripts/mutants_run.py M31 M33 M43 M44``) ran with these results:
M33, M43 and M44 killed by feed_win, and M31 passing it as a listed survivor.

The first run left twelve survivors (M05, M06, M07, M08, M10, M17, M18, M21,
M22, M24, M26 and M30), and M10 survived again for a while after the hold of
a passing run that used a column under diagnosis was added. M05 and M08 are
killed by cmd_unit on their new lines and M24 is proven equivalent, so none
of the rows that moved while listed needs an extra row.

The third draw (M47 to M50) took four lines from the tile-end walk, the
shared tile-end unit and the dump (group ``tile_end``) after the column checks
moved out of the lanes:

.. code-block:: none

   python3 scripts/mutants_draw.py tile_end:4

Before the second draw, the script was changed to keep the assignment of a
statement that follows an ``if`` on the same line out of reach, and to stop
reading ``- 1'b1`` as the literal 1. That change also changes which lines the
same command draws. Run with the rules from before the change on the same
tree, the command draws five rows that differ from M31, M32, M33, M35 and
M38. Four of them are back in the table as M43 to M46, on the lines that now
hold them. The fifth (``seen_q`` in mld_cse_win.v with ``<=`` changed to
``<``) does not build, so it stays out.

When the store staging beats moved into macros, the rows on the DMA files
(M06, M07, M09, M11, M12, M15, M40, M41 and M42) were run again with
``python3 scripts/mutants_run.py`` on commit ``4891269``, and all nine were
killed by dma_unit. M07 is the only row in mld_dma_stage.v. Its line was not
changed and moved from line 97 to line 105, so no row left the table.
After the W channel was made to wait for the staged beat (commit
``7499174``), the same nine rows were run again and all nine were killed by
dma_unit. On that commit ``proof-dma_ids``, ``proof-dma_ids_cover``,
``proof-dma_slots``, ``proof-dma_slots_cover``, ``proof-saf_alarm`` and
``proof-dma_release_cover`` passed, and ``proof-dma_release`` passed its 24
cycles.

Rows on the non-finite rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows M51 to M64 were chosen by hand, not drawn. They test the non-finite rule
of doc/numerics.rst (Exceptions) as mld_chk_lane, mld_chk_tend and mld_chk
apply it. Each condition of the rule is removed once, the rule is turned to
locate every non-finite value and to locate none, and the fixed operator list
is applied to each of the three magnitude limits, where it changes ``<`` to
``<=`` and so counts a magnitude of 2^127 as good. Four more rows change how
the lane sorts its rows. They remove the row magnitude condition on the
ordinary rows alone and on the weight check rows alone, take the magnitude
weight check row or the weight check row as an ordinary row, and count only
infinities, not NaNs. Every row names chk_unit, which catches each of them.
The draw script now numbers a new row past the highest id in the table,
because M22 left it and M56 takes three lines.

M65 and M66 were chosen by hand on the depthwise identity walk of
mld_vpu_wwalk.v. M65 lets every failing lane of a row overwrite the
reported lane, so the walk reports the last failing lane before the last
one, and M66 loads the hold of the check taps one cycle short. Both name
vpu_unit, which kills them with its case of two stuck lanes and with its
check of every checked row's wait (``python3 scripts/mutants_run.py M65
M66``).

.. list-table::
   :header-rows: 1

   * - Row
     - Change
     - Cases of chk_unit that fail
   * - M51
     - row magnitude condition removed (``row_mag_good_r0`` tied to 1 in mld_chk.v)
     - ``fp infinity row mag 2^127``, ``fp infinity row mag inf``, ``fp infinity weight row mag``
   * - M52
     - column magnitude row condition removed (``magrow_good_c0`` tied to 1 in mld_chk_tend.v)
     - ``fp nan large magrow``
   * - M53
     - ``cse_wabs`` condition removed (``wabs_good_c0`` tied to 1)
     - ``fp infinity large wabs``, ``fp infinity wabs row``
   * - M54
     - ``cse_nonfinite`` condition removed (the ``nonfinite_q`` term of mld_chk.v tied to 1)
     - ``fp infinity with cse flag``
   * - M55
     - no non-finite value located (the non-finite bit of ``tend_res`` tied to 0)
     - ``fp infinity from fault``, ``fp infinity in mirror``, ``fp infinity on weight row``, ``fp nan from fault``
   * - M56
     - every non-finite value located (the lines of M51 and M54, and ``nonfinite_c0`` of mld_chk_tend.v reduced to the two lane flags)
     - the 11 cases that expect a data exception from a non-finite value, ``fp nan in A`` and ``fp weight row overflow`` among them
   * - M57
     - ``<`` to ``<=`` on the row magnitude limit
     - ``fp infinity row mag 2^127``
   * - M58
     - ``<`` to ``<=`` on the column magnitude row limit
     - ``fp nan large magrow``
   * - M59
     - ``<`` to ``<=`` on the ``cse_wabs`` limit
     - ``fp infinity large wabs``, ``fp infinity wabs row``
   * - M60
     - row magnitude condition removed on the ordinary rows (``nonfinite_row`` in mld_chk_lane.v)
     - ``fp infinity row mag 2^127``, ``fp infinity row mag inf``
   * - M61
     - row magnitude condition removed on the weight check rows (``nonfinite_weight``)
     - ``fp infinity weight row mag``
   * - M62
     - magnitude weight check row taken as an ordinary row (``weight_row``)
     - ``fp infinity wabs row``
   * - M63
     - weight check row taken as an ordinary row (``weight_row``)
     - ``fp infinity large wabs``
   * - M64
     - only infinities counted, not NaNs (``value_nonfinite``)
     - ``fp nan from fault``

The first run of the fourteen rows, on the checker of commit ``7635aa2``
before the cases below were added, killed eight. M51, M57, M60, M61, M62 and
M64 survived, because no case put a non-finite value in a row whose own
magnitude column value was 2^127 or more while the column's magnitudes were
good, none put one on the magnitude weight check row, and none expected a NaN
to be located. Five cases were added to ``dv/chk/mld_chk_gen.py``. The
generator asserts that each tile has the magnitudes it is built for and the
class given below, and the five pass in ``make test-chk_unit`` and
``make test-chk_full`` on commit ``eac8696``.

.. list-table::
   :header-rows: 1

   * - Case
     - Tile
     - Expected class
   * - ``fp infinity row mag 2^127``
     - column 3 weighs 2^100 at k 0 and A row 2 is 2^27 there, so the magnitude column value of row 2 has the exponent of 2^127 and the magnitude row values of the other columns stay small. A fault puts an infinity in column 1 of row 2
     - data exception
   * - ``fp infinity row mag inf``
     - the same with 2^29, so the magnitude column value of row 2 overflows
     - data exception
   * - ``fp nan from fault``
     - a NaN from a fault in a data row, every magnitude good
     - located
   * - ``fp infinity weight row mag``
     - the weight check rows overflowed by a column of 2^126 weights, and an infinity from a fault in another column of the weight check row
     - data exception
   * - ``fp infinity wabs row``
     - an infinity on the magnitude weight check row beside a ``cse_wabs`` of 2^127
     - data exception

Four of the rows were also run against top_rand_stuck_infinity with
``--test`` and ``MUTANT_LIMIT=1800``, one at a time, on commit ``c83d279``.
That test catches M55. Its design verdict is a data exception, so the design
stores the infinity and four wrong bytes with no retry and commits no column,
where the model locates column 3 and commits it. M51 and M53 pass it, because
its fault-free run has no non-finite value and the infinity of its stuck bit
is located with every magnitude good, so it sees a rule that locates too
little but not one that locates too much. For the same reason it passes with
M56, which locates every non-finite value. M51 and M53 also pass
top_rand_overflow_committed_column (same options, commit ``c83d279``). In
both logs the overflow jobs end every tile with a pass or a data exception and
none located, so a condition of the rule other than the one each row removes
still holds back the infinities of that test. Which one was not traced, and
M52 and M56 were not run against it. The top-level tests below were written
for that gap.

Top-level tests of the rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A checker that locates a non-finite value which the data can explain repairs
a healthy column, so the rule is also tested through the whole design.
``top_nonfinite_fault`` and ``top_nonfinite_data``
(``dv/top/mld_top_rcase_nonfinite.svh``, ``mk/top_rcase_nonfinite.mk``) run
one-pass BF16 GEMM tiles of K 8 and N 8 with raw FP32 output on the reduced
build. Every byte, status word and counter is checked against the model, as
in the other top-level tests, and each case also fails unless the model ends
the job with the class that the rule gives. ``top_nonfinite_tile`` runs the
same tiles on the model alone and fails unless each non-finite value is held
back by the magnitude its tile is built for.

In a fault-free tile the magnitudes bound the values they belong to. A
non-finite value in a data or digit row therefore comes with a column
magnitude row value of 2^127 or more, and one on a weight check row with a
``cse_wabs`` of 2^127 or more. Without a fault, only a rule that drops every
magnitude condition (M56) locates anything. The row magnitude and ``cse_wabs``
conditions are therefore tested with bit 30 of physical column 3 stuck at 1.
As in top_rand_stuck_infinity, every value of that column already has bit 30
set except one result of 1.0, which becomes infinity.

The ``cse_wabs`` case needs the two roundings of numerics.rst. The magnitude
column value of the weight check row adds the same weight magnitudes as
``cse_wabs``, so it can stay below 2^127 only because the array adds them with
round to nearest while mld_cse rounds every add up.

.. list-table::
   :header-rows: 1

   * - Case
     - Tile
     - Expected
   * - row magnitude 2^127, stuck bit
     - A row 5 of 2^27 at k 1 meets a weight of 2^100 in column 6, so the magnitude column value of row 5 is 2^127. Column 3 has a zero weight at k 1, and its magnitude row value stays near 2^18
     - one data exception
   * - column magnitude row 2^127, stuck bit
     - weights of 2^114 in column 3 give it a magnitude row value of 1.008 * 2^127, and row 5 of 2^-114 keeps its magnitude column value near 1.0
     - one data exception
   * - ``cse_wabs`` 2^127, stuck bit
     - three rows of A and the column 3 weights +-c, +-b, +-a and 1 (a, b, c of 255 * 2^118, 2^110 and 2^102), every other weight zero. The weight check row is exactly 1.0 and becomes infinity. The magnitudes add to 2^127 - 2^103 + 1, which the array rounds to 2^127 - 2^103 and mld_cse to 2^127
     - one data exception
   * - every magnitude small, without and with the stuck bit
     - the first tile without the big row and weight
     - pass, then column 3 located and committed
   * - the three tiles above without the stuck bit (``top_nonfinite_data``)
     - as above
     - pass
   * - magnitude column overflow
     - a row 0 of 2^64 meets weights of 2^61 in columns 0 to 3 and -2^61 in columns 4 to 7. The checksum weight is zero, every data value is finite, and only the magnitude column and its mirror overflow
     - one data exception
   * - magnitude row overflow
     - rows of +-2^64 at k 0 meet a weight of 2^62 in column 3. Every data value is finite and the column sums of A cancel, so only the magnitude row overflows
     - one data exception
   * - infinite weight
     - the column magnitude tile with an infinity in column 3 at k 2, so ``cse_nonfinite`` is set
     - one data exception

Both tests and ``top_nonfinite_tile`` pass on commit ``d287bd9``
(``make test-top_nonfinite_fault``, ``make test-top_nonfinite_data`` and
``make test-top_nonfinite_tile``, 552 s with the build). The rows were then
run against them one at a time. ``python3 scripts/mutants_run.py M51 M53 M55
M56 --test top_nonfinite_fault`` ended with no-build for all four rows,
because the out-of-memory killer of the loaded machine stopped verilator_bin
or cc1plus in each build (kernel log). Each row was therefore applied to a
copy with the script's own line search, verilated without ``--build`` and
compiled with the generated make file, so that verilator_bin was no longer
resident during the compile, and ``make test-top_nonfinite_fault`` then ran
in the copy with the same flags.

.. list-table::
   :header-rows: 1

   * - Row
     - ``top_nonfinite_fault``
   * - M51
     - killed by the row magnitude case: column 3 located, committed and run again, so C[5][3] holds 1.0 where the model stores infinity, with one retry, one repair, no data exception and fault map 0x8
   * - M53
     - killed by the ``cse_wabs`` case: column 3 located and committed, with one retry, one repair, no data exception and fault map 0x8. C is as the model's, because the infinity is on the weight check row
   * - M55
     - killed by the located case: the design stores the infinity as one data exception and commits nothing, where the model locates and commits column 3
   * - M56
     - killed by all three stuck bit cases, each with column 3 committed, one retry and no data exception

``top_nonfinite_data`` has not been run against the rows, and M52, M54 and
M57 to M64 have not been run against either test. The
rows keep chk_unit as their test, because it kills each of them without a
top-level build.

Rows on the window sum store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows M67 to M72 were chosen by hand, not drawn. They test how mld_cse_win.v
reads and writes the partial sums in its register file. The draw script can
draw only from its fixed groups, and its ``window`` group spans every window
stream and window sum file, so a draw cannot be aimed at the store access.
Each row changes one operator of the script's fixed list on one line. M67,
M70, M71 and M72 take the first entry that applies, as a draw would. M68 takes
the second ``||`` of its line, and M69 removes the ``!`` where a draw would
change the ``&&``. Every row names feed_win.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Change
     - Result in feed_win
   * - M67
     - 208
     - the absolute sum update reads and writes the plain partial sum (``{1'b1, index_1}`` to ``{1'b0, index_1}``)
     - killed by ``a_read_after_write``
   * - M68
     - 293
     - no FP write-back enabled, only INT8 ones (the second ``||`` of ``next_wr`` to ``&&``)
     - killed by ``a_all_written``
   * - M69
     - 192
     - FP beats taken in successive cycles, so the absolute sum read collides with the next plain read, and INT8 beats held every second cycle (``!int_0`` to ``int_0`` in ``fp_busy``)
     - killed by ``a_one_read``
   * - M70
     - 120
     - the combine stays on tap 0 (``tap_q + 1'b1`` to ``tap_q + 1'b0``)
     - killed by ``a_read_after_write``
   * - M71
     - 292
     - the INT8 write-back enabled on every add but the INT8 one (``==`` to ``!=`` in ``next_wr_int``)
     - killed by ``a_write_opened``
   * - M72
     - 166
     - the read-out register takes a final sum written to another address than the one the stream waits for (``==`` to ``!=`` in ``out_final``)
     - killed by the model comparison (tile 0, beat 65, a window sum of tap 2)

The rows were added to the table on commit ``87c3203`` under the ids M65 to
M70 and run there with ``MUTANT_WORKERS=2 python3 scripts/mutants_run.py M65
M66 M67 M68 M69 M70``. They took the ids M67 to M72 when they joined the
table beside the two rows of the identity walk, with the same lines and
changes:

.. code-block:: none

   [mutants] 6 rows: 6 killed, 0 proven equivalent, 0 waived or listed survivors, 0 other

Five of the rows were stopped by an assertion of
``rtl/cse/mld_cse_win_chk_bind.sv`` before the model comparison was reached.
To see whether the comparison alone catches them, M67 to M71 were also run by
hand in copies without that file, and each failed feed_win. M67, M68, M69 and
M71 gave window sums that differ from ``dv/feed/win_model.py``, and M70 was
stopped by the cycle watchdog of the testbench. These runs do not count toward
the table. No test case was added for these rows.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A row in ``dv/mutants/equivalent.tsv`` gives the method and the reason. The
proof is run by ``scripts/mutants_eqy.py`` inside ``make mutants``, each
under a 600 s limit, and the row counts as equivalent only while it passes. A
time-out or an undecided result is a failure.

.. list-table::
   :header-rows: 1

   * - Method
     - Proof
     - Rows
   * - ``eqy``
     - eqy compares the module with its changed copy at their default parameters, every matched signal in one partition group, k-induction of depth 2 with bitwuzla. Names in the ``unmatched`` column (loop variables and temporaries that reach no output) are left out of the matching
     - M24, M45 (M36 left the table when its line was removed)
   * - ``miter``
     - Yosys builds a miter of the flattened module and its changed copy (``miter -equiv -flatten -make_assert``), and ABC's ``dprove`` proves that no output can differ. Every register of both copies starts at zero and the reset input is free in every cycle
     - none at present (M34 used it before its line was removed, and M31 was tried)

eqy matches registers by name, so it cannot prove a row that changes the
reset value of a register that no output can see, and the miter method is
used for those. The miter starts both copies at zero because a register
without a reset would otherwise start at unrelated values in the two copies.
Inputs before a reset can load other values into those registers, and the
reset may come in any cycle, but a power-up value that no input sequence
reaches is outside the proof. M31 was first proven with eqy, which took 268 s
of the 300 s limit it then had, on a loaded machine, and the miter proves it in about 70 s.
The miter leaves M36 undecided after 240 s, so M36 stays with eqy.

Both methods fail on visible rows. With ``--method miter``, dprove finds an
output difference for M35 (frame 9) and M37 (frame 2) in about 2 s, and with
``--method eqy`` eqy fails on both in under 10 s:

.. code-block:: none

   python3 scripts/mutants_eqy.py --method miter M35 M37

Results
~~~~~~~

The table has 68 rows. The whole ``make mutants`` of a local ``.ci/run``,
four rows at a time, on commit ``09e8119`` (the 68-row table and the RTL of
the design as it lands) ended with this line:

.. code-block:: none

   [mutants] 68 rows: 64 killed, 2 proven equivalent, 2 waived or listed survivors, 0 other

M24 and M45 were proven equivalent, and M31 and M50 are the listed
survivors. The run before it, on the 63-row table of commit
``bc6054db4c37``, before M32, M34 and M36 left it and M65 to M72 were added,
ended with this line:

.. code-block:: none

   [mutants] 63 rows: 57 killed, 5 proven equivalent, 1 waived or listed survivors, 0 other

Before that, the 25 rows whose test is chk_unit (the rows on rtl/chk, M46 and M51 to
M64) were run one at a time on commit ``8740323``, whose RTL and chk_unit are
those of ``eac8696``:

.. code-block:: none

   python3 scripts/mutants_run.py M20 M21 M27 M29 M30 M39 M46 M47 M48 M49 M50 M51 M52 M53 M54 M55 M56 M57 M58 M59 M60 M61 M62 M63 M64
   [mutants] 25 rows: 24 killed, 0 proven equivalent, 1 waived or listed survivors, 0 other

M50 is the listed survivor (README known issues). The specification gives
``chk_dump_data`` no value while ``chk_dump_valid`` is low. doc/chk.rst
(Checksum dump) defines the words by their index on the valid cycles, and
mld_vpu_dump, which was read for this, takes a word into a staging line only
on a cycle whose valid is set. No test can therefore require a value there,
and the row stays listed.

Every row of the 46-row table was killed by its test or proven equivalent
when each proof was given its time, and no row was waived. Two whole
runs of ``make mutants`` with ``MUTANT_WORKERS=3`` were made on a machine
shared with other jobs. The first (18 minutes) failed only on M31, whose eqy
proof then ran past the limit, and M31 was moved to the miter. The second (37 minutes)
ran at a load average of about 25 on 8 cores and ended with this line:

.. code-block:: none

   [mutants] 46 rows: 39 killed, 3 proven equivalent, 0 waived or listed survivors, 4 other

In that run the proofs of M34 (dprove) and M36 (eqy) ran past the 300 s
limit they then had and count as failures, and the feed_win runs of M43 and M44 ran past
the 300 s limit of a row, which is no kill. Both limits are now 600 s. The same proofs took 62 s and
160 s on a less loaded machine, and feed_win killed M43 and M44 in the first
run and in their own run.

With both limits at 600 s, a third whole run with ``MUTANT_WORKERS=3`` on the
merged design took about 20 minutes and ended with this line:

.. code-block:: none

   [mutants] 46 rows: 41 killed, 5 proven equivalent, 0 waived or listed survivors, 0 other

.. list-table::
   :header-rows: 1

   * - Row
     - Change
     - Result
   * - M10
     - ``&&`` to ``||`` in the passing-run test of mld_rcv_dec.v
     - killed by rcv_unit (case ``bad tile end during a diagnosis``)
   * - M24
     - loop bound ``<`` to ``<=`` in the row identity pipeline of mld_vpu_rchk.v
     - proven equivalent by eqy in 10 s to 24 s
   * - M30
     - reset value of ``nterm_slot_q`` in mld_chk.v
     - killed by chk_unit, which runs the mld_saf slot shadow beside the checker and fails on any cycle in which the two differ
   * - M31
     - loop bound ``<`` to ``<=`` in the column loop of mld_feed_win.v
     - proven equivalent by the miter in 71 s alone and 422 s in the second whole run; since the read data queue of mld_feed_win moved into mld_fifo_ram the miter runs past its 600 s limit (619 s alone on a quiet machine), so the row is now a listed survivor (README known issues)
   * - M34
     - reset value of ``upd_nf`` in mld_vpu_wchk.v
     - proven equivalent by the miter in 62 s alone and 177 s in the first whole run, past the limit in the second
   * - M36
     - loop bound ``<`` to ``<=`` in the partial sum loop of mld_vpu_wchk.v
     - proven equivalent by eqy in 160 s in the first whole run, past the limit in the second
   * - M45
     - ``- 1'b1`` to ``- 2'b1`` in the claim counter of mld_vpu_win.v
     - proven equivalent by eqy in 4 s
   * - M37 to M40
     - reset values and duplicated valids
     - killed by the checks added with them. vpu_unit runs the mld_saf tile-end shadow beside mld_vpu, dma_unit compares its five duplicated valids with their valids in every cycle, and a bound checker on mld_vpu_wpar requires every parity verdict to follow its transfer by exactly two cycles
   * - M43, M44, M46
     - rows added back from the old draw rules
     - killed by feed_win, feed_win and chk_unit

Random top-level regression
---------------------------

The random test runs a stream of jobs drawn from one seed through the
reduced top-level testbench (``dv/top/mld_top_random.svh``). You run a seed
with ``make test-random SEED=7 N=60``, where ``N`` is the number of jobs.
The log gives the seed, the memory timing and one line per job with its
opcode, shape, formats, flags, fault and the code the model predicts. The
job list depends only on the seed and ``N``, because the test reseeds the
SystemVerilog generator from the C generator of ``mld_tb_gen.c`` before each
group of draws. The memory model draws its READY and gap patterns on every
cycle, so they also depend on the design's timing, and a design change can
meet the same jobs with other patterns. ``make test`` runs seeds 101, 102
and 103 with 12 jobs each (``top_random_101`` to ``top_random_103``) and
seeds 301 to 308 with 20 jobs each (``top_random_301`` to
``top_random_308``). The eight 20-job seeds were fixed before they were
first run, and a failing one stays in the list.

Sweeps
~~~~~~

To run many seeds from one build, use the sweep target:

.. code-block:: sh

   make test-random-sweep FIRST=1 LAST=64 N=40 SIZE=small PAR=8

It builds the testbench of the given size once and runs every seed from
``FIRST`` to ``LAST`` with ``N`` jobs, ``PAR`` at a time (the number of
cores by default). Each seed's log is kept in ``build/sweep/<size>``, and a
line is printed as each seed ends, with the first error line of a failing
seed. A seed passes only if the testbench exits with 0 and printed its pass
line, so a crash, a silent exit and a time-out all count as failures. The
wall-clock limit per seed is ``SWEEP_TIMEOUT`` (3,600 s by default). The
summary file in the same folder lists every seed with its result and run
time, and the target exits non-zero if any seed failed.

Jobs
~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Drawn from
   * - opcode
     - GEMM (one job in three), convolution, depthwise convolution, max and average pooling. The residual add is set on 15% of the GEMM, convolution and depthwise jobs
   * - formats
     - INT8 with INT8 or raw INT32 output, or FP operands (E4M3, E5M2 and BF16, drawn apart for A and B of GEMM and convolution) with E4M3, E5M2, BF16 or raw FP32 output. Pooling keeps its input format
   * - GEMM sizes
     - 1 to the limits of the reduced build (K up to 256, 128 with BF16, N up to 512, M up to 300, or 40 when N is above 128). Three draws in ten take 30, 34 or 38, and two take 1, 2, 7, 8, 9, 15, 16, 17 or 33
   * - window shapes
     - ``H`` and ``W`` up to 40 with the same edge sizes, ``C`` up to 64, ``CO`` up to 96, and most feature maps below 400 pixels. Kernels 1 to 7 for convolution and 1 to 3 otherwise, stride and dilation 1 to 7 (1 in most draws), padding 0 to 7
   * - epilogue
     - ReLU, clip with random bounds and a zero point, where the output format allows them
   * - flags
     - interrupt 30%, barrier 25%, check rows off 15%, and the dump on 15% of the GEMM jobs with check rows on
   * - memory, per seed
     - ready 50% to 100%, response gaps 0% to 24%, reordering and read interleaving in 70% of the seeds, read latency 10 to 309 cycles plus up to 99 cycles of jitter, write latency 1 to 60 cycles

Each job gets one fault, drawn with these weights:

.. list-table::
   :header-rows: 1

   * - Fault
     - Weight
     - What is injected
   * - none
     - 40
     -
   * - operand values
     - 10
     - a NaN or an infinity in A or B, a B column of 2^120 against an A row of 64 (accumulator overflow), or cancelling sums
   * - descriptor
     - 10
     - bad CRC, a zero size, C past the window limit, A below the window base, a size over the limit, an undefined format, a misaligned C address, a reserved bit, or a kernel, stride, dilation or padding out of range
   * - fetch error
     - 3
     - SLVERR or DECERR on a beat of the descriptor fetch
   * - read error
     - 6
     - SLVERR or DECERR on a random beat of an A or B burst
   * - write error
     - 5
     - SLVERR or DECERR on a random beat of one C burst
   * - stuck bit
     - 5
     - bit 5 or 20 of a data, checksum, magnitude or spare column stuck at 1 (three in four) or 0
   * - transient
     - 5
     - bit 5 or 20 of one column flipped in one to four rows of the first tile
   * - poison
     - 5
     - one poisoned lane in an A, B, post-processor or staging read
   * - dropped W beat
     - 3
     - one W beat hidden from the port, with WREADY held high for that job
   * - lane mismatch
     - 3
     - one post-processor tile end forced to a lane mismatch on a raw FP32 job

Array faults, bus errors, poison, the dropped beat and the lane mismatch go
on a GEMM that runs alone. The model is given the same array fault. Other
jobs run one to three to a doorbell.

Checks
~~~~~~

The model predicts every status record, output byte and dump byte, and the
write check compares every W beat with the final image as it is sent. After
each doorbell the test also compares:

* ``ERR_CODE``, ``ERR_INDEX`` and ``ERR_ADDR`` for the last failing job
* ``IRQ_STATUS`` and the ``irq`` pin, then clears them
* ``CNT_TILES``, ``CNT_RETRIES``, ``CNT_TRANSIENT``, ``CNT_REPAIRS``,
  ``CNT_DATAEXC`` and ``CNT_ECC`` with the sums of the model's status words,
  after clearing them before the doorbell
* ``FAULT_MAP_LO`` and ``FAULT_MAP_HI`` after a stuck bit

The counters are not compared after a job whose status words are partly
left to the design (the retries of a stuck bit, the lane mismatch, bus
errors, poison and the dropped beat). A job that ends with an error may
have stored only bytes that are old or expected. An alarm is allowed only
from a job that may raise one (the dropped beat, a poisoned staging read,
or a job that the model ends with FATAL), and the engine is reset after
every alarm, which clears the fault map. A doorbell whose jobs have not
all retired after 800,000 cycles fails the test, and the test ends on the
cycle watchdog at 300,000 cycles plus 150,000 cycles per job.

To study one kind of job, run the binary with ``+rand_op=N`` (opcode) or
``+rand_fault=N`` (fault kind in the order of the table above, from 0).
``make test-top_random_conv_pad`` runs eight convolutions taken from failing
seeds, and ``make test-top_random_cases`` runs depthwise, pooling, write
error and dump jobs from failing seeds, each beside a variant without the
suspected feature.

The stream leaves out the lane force of ``build/top/small_win``, the
watchdog code, the dump flag on window jobs, forced shadow and duplicate
faults (``top_saf_force``) and a reset during a job.

Results
~~~~~~~

These runs were made with ``make test-random`` at the reduced size and 12
jobs per seed, on a shared machine where one seed took 20 s to 7 minutes.
The runs of seeds 1 to 38 were made before the test reseeded its generator
per group of draws, so those seeds now give other job lists. The failing
jobs are described below by their shapes, which you can rebuild with
``top_random_conv_pad`` or by hand.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - seeds 1 to 14 and 22 to 38 (31 seeds, 372 jobs)
     - 22 pass, 8 fail and 1 aborted (seed 24, the model's buffer overrun fixed since, see below)
   * - ``top_random_101``, ``top_random_102`` after the reseeding
     - pass, in 30 s and 18 s on the committed testbench
   * - ``top_random_103`` after the reseeding
     - fails. A BF16 convolution to raw FP32 (H 8, W 16, C 22, CO 1, kernel 1x2, padding 2,0,0,2, two output rows wholly in the padding) ends FATAL with cause 0x01
   * - ``top_random_conv_pad``
     - fails on four of its eight convolutions
   * - ``top_random_cases``
     - fails on four of the seven jobs it reaches, see the table below (265 s)

All three tests pass on commit ``09e8119`` in ``make test`` after the fixes below.

The failing seeds fall into these cases. In each, the model completes the
job and the design does not.

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Expected
     - Seen
     - Seeds
   * - a convolution with an output pixel whose window lies wholly in the padding (``PB`` or ``PR`` above the dilated kernel's reach)
     - the job completes
     - FATAL with cause 0x01 (``rcv_fatal``), two retries and one column committed, and in seeds 1, 7 and 13 output bytes that differ from the model stored before the alarm
     - 1, 7, 13, 35, 102, ``top_random_conv_pad``
   * - a convolution with ``K = KH * KW * ceil(C/32) * 32`` equal to 256, the reduced build's limit
     - the job completes
     - FATAL with cause 0x01; the same jobs with K of 128 pass
     - 101, 102, ``top_random_conv_pad``
   * - E4M3 depthwise convolution to raw FP32 with kernel 3x1 and dilation 5 (seed 22), INT8 average pooling with kernel 1x3 and padding 0,7,1,2 (seed 28)
     - the model's outputs
     - 160 and 2,337 differing bytes stored, the jobs complete. Average pooling with only rows in the padding passes in ``top_random_cases``
     - 22, 28
   * - SLVERR or DECERR on a write response of a C burst that is not the job's last
     - the job ends with WR_SLVERR or WR_DECERR and no alarm
     - the non-fatal alarm 0x10, and in seeds 24 and 103 the next fault-free jobs end with STCOUNT (0x21)
     - 8, 24, 101, 103, ``top_random_cases`` (SLVERR on beat 0 of the first burst)
   * - an FP GEMM with the dump flag and K below 32 (BF16 194x8x6 to E4M3, E5M2 17x34x16 with a NaN in A)
     - the dump records of the model
     - 287 and 47 differing dump bytes with the job completed. In ``top_random_cases`` the BF16 job ended FATAL with cause 0x01 in one build and left the ring stopped in the committed one, and the same job with K of 38 passed. Tiles of one or two passes delivered their rows while the previous dump was still read from the checker's single-port RAMs. mld_rcv now holds a dumped tile on ``chk_dump_busy`` (doc/chk.rst), and ``top_dump_spacing`` passes
     - 22, 37, ``top_random_cases``, ``top_dump_spacing``
   * - E4M3 depthwise convolution to raw FP32, kernel 3x1 with dilation 4 or 5 (H 10, W 4, C 8)
     - the model's outputs
     - zeros in part of the output, the job completes, with and without a window that lies wholly in the padding
     - ``top_random_cases``

Seed 24 first aborted with a heap error in the C model. A job with M_t and K
both below ``DCOLS + 2`` overran the model's check-row scratch buffers,
which were sized for a column of M_t or K values only. They are now sized
for the check weights too, and ``model_py`` and ``model_dpi`` pass after the
change. The seeds above ran before the fix.

The eight 20-job seeds of ``make test`` were first run on the commit that
added them, before the planner, dump and recovery fixes described below.
Seeds 302 to 307 passed. Seed 301 failed on an E5M2 convolution whose last
M-tile read only padding rows, which loaded a wrapped band row count, and
seed 308 failed on a stuck column that the design committed while the model
skipped the witness of a column past a narrowed tile. Both pass once those
causes were fixed, and all eight passed when run again with
``scripts/random_sweep.py`` on the merged design (178 s to 352 s each, two
at a time on a loaded machine).

Sweep results
~~~~~~~~~~~~~

The seeds below ran at the reduced size with 40 jobs each unless the table says otherwise, on the design
after the fixes that their failures led to.

.. list-table::
   :header-rows: 1

   * - Seeds
     - Command
     - Result
   * - 1000 to 1029
     - ``scripts/random_sweep.py`` (the script of ``make test-random-sweep``)
     - 30 of 30 pass. These include the 18 seeds that failed before the planner, dump, model and testbench fixes
   * - 1100 to 1174
     - ``make test-random-sweep FIRST=... LAST=... N=40 PAR=2``, in three ranges
     - 74 of 75 pass. Seed 1103 failed on a tile issued before a stuck column was committed, which passed its check with an error below the FP threshold and was released with the old column's values. mld_rcv now holds such a run until the diagnosis ends and runs it again if the column is committed. ``top_rand_stuck_below_threshold_in_flight`` replays the job and passes after that change. The whole range was not run again
   * - 1500 to 1508, full size, 20 jobs each
     - ``make test-random-sweep FIRST=1500 LAST=1509 N=20 SIZE=full PAR=2`` (seed 1509 did not run in the time)
     - 8 of 9 pass. Seed 1506 failed because the random test drew a BF16 K past the full-size limit of 1,280 for a read-error job, which ended LIMIT. The draw now counts the limit in whole 32-element blocks, and ``top_rand_bf16_k_edge`` covers the edge at both sizes. Seed 1506 passes with the new draw
   * - 2000 to 2130
     - ``make test-random-sweep FIRST=2000 LAST=2199 N=40``, stopped after 131 seeds had ended
     - 129 of 131 pass, on the commit before the own-map witness run and the release hold. Seed 2070 failed on its transient count: with column 2 committed, bit 5 of logical column 7 stuck at 0 showed on the original run but not on its witness, which ran on a narrowed map with zero weights, so the column was never committed. The diagnosis now repeats such a run on its own map, and ``top_rand_stuck_witness_zero`` replays the seed's two jobs and passes. Seed 2075 failed in the testbench, whose scoreboard did not register the part of a window job's output tensor that already held its result; it passes after that fix with the same cycle count
   * - 1600 to 1608, full size, 20 jobs each
     - ``make test-random-sweep FIRST=1600 LAST=1609 N=20 SIZE=full PAR=1`` (seed 1609 did not finish in the time)
     - 9 of 9 pass (584 s to 3,292 s each), on the same commit as seeds 2000 to 2130
   * - 3000 to 3199
     - ``make test-random-sweep FIRST=3000 LAST=3199 N=40``, stopped after 108 seeds had ended, once the two failures below were found to be testbench errors
     - 107 of 108 pass, on the commit with the own-map witness run and the release hold, before the mld_saf record compares. Seed 3136 failed in the write check of a FATAL job, which refused four bytes of a tile that had passed beside the fatal tile with a stuck bit's error below the FP check bound. The specification allows that release (README known issues), so the write check now also accepts the values of the tiles that pass with the fault. ``top_rand_third_column_beside`` replays the seed's three jobs and passes
   * - 1700 to 1707, full size, 20 jobs each
     - ``make test-random-sweep FIRST=1700 LAST=1709 N=20 SIZE=full PAR=2``, stopped before seeds 1708 and 1709 ended
     - 7 of 8 pass (438 s to 1,082 s each), on the same commit as seeds 3000 to 3199. Seed 1703 failed because the scoreboard ran the model with the old threshold rule ``n = b``, so the model committed a stuck column whose error on a tail-stripe padding column lay between ``b`` and the specified bound. The scoreboard now uses the specified rule, ``top_rand_stuck_tail_column_replay_full`` replays the job, and the seed passes with the fixed testbench (273 s). The earlier sweeps ran with the old rule too
   * - 3200 to 3232, 3300 to 3334 and 3360 to 3377
     - ``make test-random-sweep FIRST=3200 LAST=3399 N=40``, run in ranges from one build and stopped for time after 86 seeds had ended
     - 86 of 86 pass, with both testbench fixes and the mld_saf record compares, on the commit before the rerun of a failed own-map witness run decided at its verdict was moved to a free slot
   * - 1710 to 1714, full size, 20 jobs each
     - ``make test-random-sweep FIRST=1710 LAST=1719 N=20 SIZE=full PAR=2``, stopped before seed 1715 ended
     - 5 of 5 pass (255 s to 1,151 s each), on the same commit as seeds 3200 to 3377
   * - 3400 to 3481 (without 3478)
     - ``make test-random-sweep FIRST=3400 LAST=3599 N=40``, run in ranges from one build and stopped for time after 81 seeds had ended
     - 81 of 81 pass (45 s to 272 s each), on the design with the early own-map rerun in a free slot
   * - 3600 to 3799
     - ``make test-random-sweep FIRST=3600 LAST=3799 N=40``, run in ranges from one build
     - 200 of 200 pass (41 s to 786 s each on a loaded machine), on the RTL before the mld_vpu split and the testbench sampling change. Seeds 3600 and 3701 gave the same job lists and results when run again on the split mld_vpu with the new testbench
   * - 1720 to 1729, full size, 20 jobs each
     - ``make test-random-sweep FIRST=1720 LAST=1729 N=20 SIZE=full PAR=2``
     - 9 of 10 pass (173 s to 1,786 s each), on the same commit as seeds 3600 to 3799. Seed 1729 fails in job 12, a fault-free BF16 GEMM whose tile of 5 rows has weight check rows that overflow while its corner is finite and below 2^127. mld_chk then followed a corner-only rule for non-finite values, the model followed the per-row rule in numerics.rst, and the tile ended FATAL where the model expected a data exception. mld_chk now follows numerics.rst (Exceptions), and top_rand_overflow_committed_column, its full-size form and the two full-size replays of the seed pass. The seed itself passes on commit ``0eebdea76745`` (below)
   * - 6000 to 6035
     - ``make test-random-sweep FIRST=6000 LAST=6199 N=40 PAR=3``, stopped after 36 seeds so that the machine could run the merged design
     - 36 of 36 pass (80 s to 350 s each), on commit ``10e79c53ce2c``, the checker with the non-finite rule of numerics.rst and the old tile-end lanes
   * - 6200 to 6256 and 6300 to 6319
     - ``make test-random-sweep FIRST=6200 LAST=6399 N=40``, run in two ranges from two builds of the same RTL and stopped for time after 77 seeds had ended. Seeds 6300 to 6319 ran on a testbench that binds the checker's assertions (``walk_not_cut`` among them), seeds 6200 to 6256 on one that does not
     - 77 of 77 pass, on the design with the non-finite rule, the shared tile-end walk of the checker, the recovery state fix and the store staging banks of mld_dma
   * - 1740 to 1743 and 1745 to 1747, full size, 20 jobs each
     - ``make test-random-sweep FIRST=1740 LAST=1749 N=20 SIZE=full``, in two ranges, stopped for time before seeds 1744, 1748 and 1749 ended
     - 7 of 7 pass (913 s to about 1,500 s each on a machine loaded about three times over), on the same RTL as seeds 6200 to 6256
   * - 6400 to 6526
     - ``make test-random-sweep FIRST=6400 LAST=6599 N=40 PAR=3``, stopped after 127 seeds once the cause of its two failures was fixed
     - 125 of 127 pass, on commit ``ae953b6cf12d``. Seeds 6416 and 6437 failed with wrong bytes in every store after a pooling job, until the next reset. The W channel of mld_dma took a beat from its empty flop queue when a one-beat burst followed a burst whose beats were still in the staging banks, and every later store was one beat off. The W channel now waits for the queue's valid, ``top_rand_staging_lag_pool`` fails before that change and passes after it, and both seeds pass on the fixed RTL
   * - 1750 to 1759, full size, 20 jobs each
     - ``make test-random-sweep FIRST=1750 LAST=1759 N=20 SIZE=full PAR=2``
     - 10 of 10 pass, on commit ``ae953b6cf12d``, before the W channel fix
   * - 6600 to 6799
     - ``make test-random-sweep FIRST=6600 LAST=6799 N=40 PAR=5``
     - 200 of 200 pass (42 s to 144 s each, 3,247 s in all), on commit ``0eebdea76745`` with the W channel fix, before the depthwise check was rebuilt
   * - 1760 to 1769, full size, 20 jobs each
     - ``make test-random-sweep FIRST=1760 LAST=1769 N=20 SIZE=full PAR=2``
     - 10 of 10 pass (65 s to 492 s each, 1,337 s in all), on commit ``0eebdea76745``
   * - 6800 to 6899
     - ``make test-random-sweep FIRST=6800 LAST=6899 N=40 PAR=5``
     - 100 of 100 pass (35 s to 158 s each, 1,858 s in all), on commit ``0e1483e``, with the window sums in a register file and the shared identity walk
   * - 1770 to 1774, full size, 20 jobs each
     - ``make test-random-sweep FIRST=1770 LAST=1774 N=20 SIZE=full PAR=2``
     - 5 of 5 pass (657 s in all), on commit ``0e1483e``
   * - 1729, full size, 20 jobs
     - ``make test-random-sweep FIRST=1729 LAST=1729 N=20 SIZE=full``
     - passes (261 s), on commit ``0eebdea76745``. This is the seed that found the conflict of the non-finite rules
   * - 7100 to 7105 and 7120 to 7122
     - ``make test-random-sweep FIRST=7100 LAST=7119 N=40 PAR=1`` and ``FIRST=7120 LAST=7139``, run side by side and stopped for time while seeds 7106 and 7123 were running
     - 9 of 9 pass (213 s to 508 s each), on the RTL of ``fc2f3e8d9c58`` with the tap index of the weight sums registered in every data column. Seeds 7106 to 7119 and 7123 to 7139 did not run
   * - 7200 to 7229
     - ``make test-random-sweep FIRST=7200 LAST=7229 N=40 PAR=2``
     - 30 of 30 pass (3,937 s in all), on commit ``c7ed8115`` with the read data queues of mld_feed in register file macros, the dump column words of mld_chk in macros at the full size and the registered tap index of mld_cse
   * - 6900 to 6979
     - ``make test-random-sweep FIRST=6900 LAST=6979 N=40 PAR=3``
     - 80 of 80 pass (38 s to 84 s each, 1,667 s in all), on commit ``1e1f4bf``
   * - 1775 to 1777, full size, 20 jobs each
     - ``make test-random-sweep FIRST=1775 LAST=1777 N=20 SIZE=full PAR=2``
     - 3 of 3 pass (113 s to 140 s each, 250 s in all), on commit ``1e1f4bf``
   * - 1000 to 1029
     - ``make test-random-sweep FIRST=1000 LAST=1029 N=40 PAR=7``
     - 30 of 30 pass (310 s in all), on commit ``98c4bee``, whose RTL is that of ``1e1f4bf``

Each root cause found by a failing seed has a directed test. These tests,
the directed cover cases, the stuck bit that drives a finite result to
infinity and the cases of the non-finite rule are kept in files named after
what they exercise. Each name has a
file ``dv/top/mld_top_rcase_<name>.svh`` with its package and class
``mld_top_rcase_<name>``, and a make file ``mk/top_rcase_<name>.mk``:

.. list-table::
   :header-rows: 1

   * - Name
     - Tests
   * - ``staging_stuck``
     - ``top_rand_dw_staging_align``, ``top_rand_conv_band_in_padding``, ``top_rand_stuck_second_column``, ``top_rand_stuck_below_threshold_in_flight``
   * - ``padding_fatal``
     - ``top_rand_stuck_pad_column``, ``top_rand_band_in_padding``, ``top_rand_dump_int8_short_k``, ``top_rand_fatal_released_beside``
   * - ``short_shapes``
     - ``top_rand_conv_empty_band``, ``top_rand_dump_short_k_fatal``, ``top_rand_dw_e4m3_one_row``
   * - ``dump_overlap``
     - ``top_rand_dump_overlap_last_mtile``, ``top_rand_dump_overlap_one_pass``, ``top_rand_dw_raw_kernel_3x1``
   * - ``odd_taps_k_edge``
     - ``top_rand_dw_staging_odd_taps``, ``top_rand_pool_pad_band``, ``top_rand_bf16_k_edge`` (and ``_full``)
   * - ``dump_witness``
     - ``top_dump_spacing``, ``top_witness_past_ncols``, ``top_rand_pass_on_committed_column``
   * - ``narrowing``
     - ``top_rand_stuck_witness_zero``
   * - ``last_pixel``
     - ``top_rand_pool_last_pixel``, ``top_rand_pool_last_pixel_replay``
   * - ``third_column``
     - ``top_rand_third_column_beside``, ``top_rand_second_column_beside``
   * - ``tail_column``
     - ``top_rand_stuck_tail_column`` (and ``_full``), ``top_rand_stuck_tail_column_replay_full``
   * - ``cover_paths``
     - ``top_rand_column_paths``, ``top_rand_lane_twice``, ``top_rand_large_sizes``
   * - ``overflow``
     - ``top_rand_overflow_committed_column`` (and ``_full``), ``top_rand_overflow_committed_replay_full``, ``top_rand_overflow_replay_full``, ``top_rand_stuck_infinity`` (and ``_full`` and ``_tile``)
   * - ``nonfinite``
     - ``top_nonfinite_fault``, ``top_nonfinite_data``, ``top_nonfinite_tile``
   * - ``staging_lag``
     - ``top_rand_staging_lag_pool``

The seed replay that several of these tests use is in
``mld_top_rcase_padding_fatal.svh``.

False alarms through the design
-------------------------------

``make falsealarm`` measures the false-alarm rate on the model alone.
``make falsealarm-rtl`` runs fault-free FP tiles through the reduced design
instead, outside ``make test``. It builds the reduced testbench and runs the
test ``falsealarm`` (``dv/top/mld_top_falsealarm.svh``) in ``FA_CHUNKS``
chunks (16 by default) with seeds from ``FA_SEED`` on, ``PAR`` at a time,
until each chunk has its share of ``FA_TILES`` (100,000 by default). The
chunk logs are kept in ``build/falsealarm_rtl``.

Each chunk submits GEMMs in batches of four and checks every job's status
record and output bytes against the model as in any other test. The jobs are
cheap and have many stripes.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
   * - M
     - even, 2 to 12
   * - K
     - 2 to 24
   * - N
     - 24 to 32 stripes of ``DCOLS`` columns
   * - A and B formats
     - E4M3, E5M2 and BF16, B equal to A in about two jobs of three and drawn freely otherwise
   * - output format
     - E4M3, E5M2, BF16 or FP32
   * - value set
     - in turn: random values in (-1,1), random values in (-100,100), A rows mirrored in pairs so that every column sum of the tile cancels, and B columns mirrored within each stripe so that every row sum of the stripe cancels

In the two cancelling sets the range is (-1,1) or (-100,100), and the last
bit of one element per sum is flipped in about half of the sums, so the sums
are exactly zero or one unit in the last place away from it.

A chunk counts tiles, retries, transients and committed columns from the
status records (words 3 to 5) and compares the sums with ``CNT_TILES``,
``CNT_RETRIES``, ``CNT_TRANSIENT``, ``CNT_REPAIRS`` and ``CNT_DATAEXC`` at
the end. It fails on any retry, transient or committed column, on a fault
map that is not empty, and on any job that differs from the model. The
target adds up the chunks and prints the tile count and the number of false
alarms (tiles retried). It fails if a chunk failed, if fewer than
``FA_TILES`` tiles were counted, or if any tile was retried, counted as a
transient or repaired.

A tile costs about 100 cycles, and 100,000 tiles take about 97 CPU
minutes, or about 13 minutes on eight free cores.

``make falsealarm-rtl PAR=3`` on commit ``4e9e77a94f0d`` counted 100,926
tiles in 3,604 jobs (25,334 in (-1,1), 25,220 in (-100,100), 25,141 with
cancelling A columns and 25,231 with cancelling B rows) with no retry,
transient, committed column or data exception, so no false alarm, and every
job matched the model. It took 1,332 s with the build, three chunks at a
time. The same chunks gave the same counts on the commit that added the
target, before the planner, dump, recovery, checker and DMA changes since.

Coverage
--------

``make coverage`` builds the testbenches again with Verilator
``--coverage-line --coverage-user`` and ``+define+MLD_COVER`` into
``build/cov/build``, runs the tests of ``make test`` on those builds and
reports line, branch and functional coverage. The reduced top-level
testbench and the reference model are built first, with ``TOP_JOBS``
compile jobs. The testbench's run-once code (the Verilator ``Slow`` files)
is compiled with ``-O0`` to shorten the build, and the rest with ``-O1``.
``COV_JOBS`` tests then
run at a time (two by default), each under a time limit of ``COV_TIMEOUT``
seconds (3600 by default) and each in its own folder under
``build/cov/run``. The recovery, safety and directed coverage tests
(``COV_FIRST``) start first, so that a run cut short still holds the data
that only they give. The folder links to the tree and has a ``build`` folder
of its own, whose ``cov``, ``results`` and ``logs`` entries lead to
``build/cov``. A test therefore finds every file where it expects it, while
``coverage.dat`` and ``cover_<test>.txt`` land in a folder of their own, the
results go to ``build/cov/results`` and ``build/cov/logs`` apart from those
of ``make test``, and whatever a test writes under a fixed ``build/`` path is
removed with its folder.

Four tests need other builds. top_residual_fault, top_dw_lane_fault and
top_pool_lane_fault run on the build with the window stream force, and
top_perf_256 on the full-size build. These two builds are compiled with
``-O0`` on one core in the background while the other tests run
(``build/cov/late-build.log``), and the four tests run last. The full-size
build takes functional and user coverage only, without
``--coverage-line``. With line coverage its model is about 300 MB of C++
that did not compile within a run on the shared machine, so top_perf_256
gives no line or branch data. You can give
``COV_FULL_FLAGS="--coverage-line --coverage-user +define+MLD_COVER"`` to
build it with line coverage.

After the last test the results are compared with the known-issues list of
this README, as in ``make test``. A test that runs past the time limit is
recorded as ``timeout`` and fails the target even when it is listed, and a
test that leaves no result is recorded as ``missing``. The report is written
in any case, and the target fails when a result is not as expected or when
the report fails. The log begins with the commit and ends with the duration
of the run.

.. list-table::
   :header-rows: 1

   * - Target
     - Action
   * - ``make coverage``
     - build, run every test, check the results and report, from an empty ``build/cov/dat``
   * - ``make coverage-run COV_TESTS="..."``
     - run the named tests, check their results and add their data to ``build/cov/dat``, replacing their earlier data
   * - ``make cov-<test>``
     - run one test with coverage, without checking its result
   * - ``make coverage-build-late``
     - build the window stream force and full-size testbenches with coverage, where they are missing
   * - ``make coverage-report``
     - merge the data in ``build/cov/dat`` into ``build/cov/merged.dat`` and write ``build/cov/report.txt``

The unit scripts that build their own testbench
(``dv/chk/run_unit.sh``, ``dv/acc/run_unit.sh``, ``dv/feed/run_feed.py``
and ``dv/feed/run_feed_win.py``) and ``dv/fault/run_fault.sh`` take their
build folder from ``MLD_BUILD`` and extra Verilator options from
``MLD_COVER_FLAGS``, which ``make coverage`` sets. Without them they build
into ``build`` as in ``make test``. The feed scripts and pea_unit
(``dv/pea/run_unit.sh``) run their testbench several times in one working
directory, so each run writes its own ``coverage_<run>.dat``. The
simulation time limits of the feed scripts are three times longer under
coverage. The hazard runs of pea_unit stop at their first failed
checker assertion, where Verilator aborts without writing coverage data,
so pea_unit keeps the data of its two legal runs only
(``coverage_legal.dat`` and ``coverage_checkrows.dat``).

Each test leaves ``<test>.dat`` and, for a top-level test, ``<test>.cover``
in ``build/cov/dat``. The data of a test whose runs wrote several files is
merged into its ``<test>.dat``. A test that writes no coverage data leaves
``<test>.none`` instead and is listed in the report. These are the tests
that simulate no RTL (model_py, model_recover, cmd_regs_header), the
gate-level tests (gls_common_secded, gls_common_fifo) and fault_smoke, which
simulates a Yosys netlist of mld_pe_narrow in kyupy and so has no Verilator
options to take. model_dpi builds with the options, but its data holds no
point of ``rtl/``.

Line and branch coverage
~~~~~~~~~~~~~~~~~~~~~~~~

The report gives the line and branch coverage of every unit
(``rtl/<unit>/``, with the functions of ``rtl/include`` as unit
``include``) against 90% each. A line point is a Verilator statement block
and a branch point is one arm of an ``if`` or ``case``. A point is counted
once for its place in the source file, and it is hit when any instance in
any testbench ran it. The report also gives the figures with the points of
every instance counted apart, for information only. Every file below 90% is
listed with the lines that hold a missed point.

A line that the reduced build cannot reach is excluded in
``dv/coverage/exclusions.txt``, one a line as ``rtl/<unit>/<file>:<line>``
followed by the reason. The report lists every exclusion with its reason
and fails when an excluded line was hit.

Functional coverage
~~~~~~~~~~~~~~~~~~~

Functional coverage is counted by the testbench itself, in the class
``mld_top_cover`` (``dv/top/mld_top_cover.svh``), with one integer counter
per bin and per cross bin. SystemVerilog covergroups are not used, because
Verilator 5.052 keeps the counters of a covergroup registered with the
coverage writer after the covergroup's object is freed, and every
top-level test builds and drops the directed-case classes derived from the
random class. ``coverage.dat`` was then read from freed memory and showed
counts such as 1600416877 on bins that were never sampled.

The test environment holds one counter object for the whole test, so every
top-level test counts. The random class and the directed cases derived from
it sample each job with its opcode, formats, status code, drawn fault and
recovery, and its sizes and window settings. The other top-level tests
sample the formats and the status code of every job they check. The
testbench module counts the recovery paths and the first alarm cause after
each reset from the design's signals, in every top-level test. A sample
whose value falls in no bin of a point is counted as outside that point,
and a cross bin counts only when every point of the cross hits a bin. A job
that ends with a descriptor fetch error never runs, so it is sampled for
its fault kind only. The crosses count jobs that the validator accepts: a
job refused with FORMAT is counted outside the opcode by format and the
format pair crosses, and the sizes of a job refused with LIMIT outside the
size cross.

.. list-table::
   :header-rows: 1

   * - Group
     - Bins
   * - ``cg_job``
     - opcode, A and B format, output format, opcode by A format by output format, the format pair, every status code, every fault kind, and the recovery of the job (clean, plain retry, transient, repair, fatal)
   * - ``cg_window``
     - stride and dilation (1, 2, 3 to 7, refused), padding (0, 1 to 3, 4 to 7, refused) and kernel size, per axis
   * - ``cg_size``
     - M, N, K, ``H``, ``W``, ``C`` and ``CO`` by size (1, 2 to 7, 8, the edges 30, 34 and 38, above 256)
   * - ``cg_verdict``
     - verdict class by A format, from the tiles of jobs that run alone
   * - ``cg_alarm``
     - the first alarm cause after each reset
   * - ``cg_recovery``
     - every recovery path taken, in the table below

.. list-table::
   :header-rows: 1

   * - Path
     - Counted when
   * - ``retry``
     - ``rcv_cnt_retry`` pulses
   * - ``transient``
     - ``rcv_cnt_transient`` pulses
   * - ``commit``
     - ``rcv_cnt_repair`` pulses
   * - ``spare_condemned``
     - the spare column (``DCOLS+2``) enters ``rcv_fmap`` other than by a map write
   * - ``witness_retry``
     - ``rcv_state`` enters 3 (witness retry issued)
   * - ``own_map_witness``
     - ``rcv_state`` enters 4 (own-map witness run of a narrowing diagnosis issued)
   * - ``narrowing``
     - ``rcv_fmap`` goes from one to two excluded columns other than by a map write
   * - ``third_column``
     - a located verdict whose failing columns outside the map would exclude three or more with it
   * - ``unlocated_fatal``
     - ``rcv_fatal`` rises after an unlocated verdict or a failing lane check
   * - ``located_fatal``
     - ``rcv_fatal`` rises after a located verdict

Witness runs are counted when they are issued, on entry to ``rcv_state``
3 or 4, so a run that waits for issue is counted once whichever state it
waits in.

The counts are written after every batch of the random class and when the
test ends. In a testbench built with ``+define+MLD_COVER``, as
``make coverage`` builds it, the file is ``cover_<test>.txt`` in the working
directory. You can also give ``+cover_file=<path>`` to any build of the
testbench to write the counts of one run. The file holds these lines:

.. list-table::
   :header-rows: 1

   * - Line
     - Meaning
   * - ``samples <group> <count>``
     - samples taken by the group
   * - ``bin <group> <point> <bin> <count>``
     - hits of one bin. A cross bin is named by its bins joined with commas (``gemm,int8,int32``)
   * - ``outside <group> <point> <count>``
     - samples that fall in no bin of the point
   * - ``end <lines>``
     - the number of ``bin`` and ``outside`` lines, written last

``scripts/coverage_report.py`` sums the files of all tests and lists every
bin with its count. ``scripts/coverage_report.py --functional <dir>``
reports the functional files of a folder alone. The report fails when a
file has a line it cannot parse, has no end line, holds other bins than the
other files, or has a point whose bins and outside count do not add up to
the samples of its group. It also fails when no test wrote a file, when a
bin without an exclusion reason is not hit, and when an excluded bin is hit.

Cross bins that no legal job reaches are excluded in the report, each with
its reason: INT8 operands with an FP output and FP operands with an INT8
output, pooling with an output format other than its input format, INT8
paired with an FP format, K above 256, and the data exception verdict of
an INT8 tile (INT8 checks are exact integer compares, which are always
evaluable). The status codes CRC and FETCH (no status record is written,
because the status address cannot be trusted) and XF_WINDOW (not
reachable from a valid descriptor, which the window jobs with input rows of
64 KiB or more in the ``top_row64k_*_full`` tests and the closed windows
of ``top_tight_windows`` back) are excluded too. The CRC code is still
checked in ``ERR_CODE`` by top_desc_errors.

The directed cases of ``mk/top_rcase_cover_paths.mk`` aim at bins that the other
tests leave empty:

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``top_rand_column_paths``
     - bit 20 of the spare stuck at 1 (spare condemned), then bit 20 of physical columns 1, 3 and 5 stuck at 1 in turn on the growing map (witness retry and commit, own-map witness run and narrowing, third column and a located fatal end). Every job is compared with the model, and a case fails when its path is not seen
   * - ``top_rand_lane_twice``
     - a one-tile INT8 GEMM whose tile end fails the lane check on both runs, expected FATAL with an unlocated fatal path
   * - ``top_rand_large_sizes``
     - max pooling with ``H`` 260, average pooling with ``W`` 260 (refused with FOOTPRINT at the reduced size) and a convolution with ``CO`` 260

The directed cases of ``mk/top_cov.mk`` (``dv/top/mld_top_cov_cases.svh``)
take the bins that the random seeds reach only by their draw, and the alarm
causes that no other top-level test raises. Every job is compared with the
model.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``top_cov_formats``
     - 14 GEMMs, 14 convolutions and 14 depthwise convolutions, one for each legal pair of A format and output format, and max and average pooling in each format. The GEMMs and convolutions take B in every FP format pair. Together the jobs give M, N, K, ``H``, ``W``, ``C`` and ``CO`` the sizes 1, 2 to 7, 8, 30, 34 and 38 (M and N also 260), stride and dilation 2 and 3 to 7, and padding up to 7, and each must end without error. A depthwise convolution with ``C`` 260 follows, then four refused windows: dilation 0 and 9 (DILATION), padding 9 (PADDING) and stride 8 (STRIDE)
   * - ``top_cov_verdicts``
     - an 8 x 8 x 1 GEMM in each format whose column 4 holds in rows 0 and 1 two results that differ in one bit (bit 5 for INT8, bit 20 of the FP32 result otherwise) and share their exponent. The bit is flipped in both rows of the first run, so the row checks fail and the column sum keeps its value, and the first run must give an unlocated verdict. The same GEMM with the bit flipped in row 0 alone must give a located verdict. The retry of each must pass. Then an 8 x 8 x 1 GEMM with a NaN in A in each FP format, whose verdict must be a data exception, and a BF16 by E4M3 GEMM with a write error armed as in the random stream
   * - ``top_cov_alarms``
     - an INT8 GEMM with ``cmd_st_exp_valid`` and its duplicate held at 0, which must end with STCOUNT (error address 0) and raise the non-fatal alarm with first cause 0x11 and no events but 0x10 and 0x11. Then a read error on A with ``dma_abort_done`` and its duplicate held at 0, which must raise the fatal alarm with cause 0x03 between 4,096 and 4,100 cycles after the abort is taken, with event 2 alone and ``STATUS.fatal``. A clean job follows each reset

Coverage results
~~~~~~~~~~~~~~~~

``make coverage COV_JOBS=2`` ran to its end in one pass on commit
``c4c7943``, whose RTL is that of the design as it lands, with every bound
checker in the top-level builds. It started at 18:25 UTC beside two layouts,
a local run of the CI targets and other builds on an 8-core machine and ended
after 81 minutes. All 154 tests of that commit ended as expected from the
known-issues list, and 146 of them wrote coverage data. cmd_regs_header,
fault_smoke, gls_common_fifo, gls_common_secded, model_py and model_recover
simulate no RTL, and top_nonfinite_tile and top_rand_stuck_infinity_tile
build their own testbench outside the coverage build, so these eight give
none. The report meets the target.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Against 90%
   * - acc
     - 98.1% (52 of 53)
     - 100.0% (94 of 94)
     - meets
   * - chk
     - 100.0% (176 of 176)
     - 99.6% (247 of 248)
     - meets
   * - cmd
     - 98.4% (239 of 243)
     - 99.0% (483 of 488)
     - meets
   * - common
     - 100.0% (12 of 12)
     - 100.0% (44 of 44)
     - meets
   * - cse
     - 100.0% (130 of 130)
     - 100.0% (230 of 230)
     - meets
   * - dma
     - 100.0% (87 of 87)
     - 100.0% (256 of 256)
     - meets
   * - feed
     - 100.0% (132 of 132)
     - 100.0% (236 of 236)
     - meets
   * - functions in rtl/include
     - 100.0% (31 of 31)
     - 93.3% (28 of 30)
     - meets
   * - pea
     - 100.0% (48 of 48)
     - 100.0% (66 of 66)
     - meets
   * - rcv
     - 99.2% (117 of 118)
     - 98.9% (174 of 176)
     - meets
   * - saf
     - 96.2% (75 of 78)
     - 98.9% (178 of 180)
     - meets
   * - spm
     - 100.0% (50 of 50)
     - 95.6% (65 of 68)
     - meets
   * - vpu
     - 100.0% (270 of 270)
     - 99.6% (458 of 460)
     - meets

The files still below 90% are ``rtl/acc/mld_acc_bind.sv`` (85.7% of lines,
line 91) and ``rtl/saf/mld_saf_drain.v`` (76.9% of lines). The drain
monitor misses the planner bound reached while a tile is still in a unit
(lines 92 to 96) and a tile held in mld_feed at the unit bound (line 109).
The ten excluded lines are those of ``logical_col``, ``cand_use`` and
``cand_mag`` in ``mld_pea.v``, functions that are called with constant
arguments only, so Verilator folds them at elaboration. None of them was
hit.

Functional coverage comes from the 126 top-level tests with data, the
full-size top_perf_256 among them. All 239 bins that are not excluded are
hit. The 81 excluded bins are listed in the report with their reasons, and
none of them was hit.

.. list-table::
   :header-rows: 1

   * - Group
     - Samples
     - Bins hit
   * - ``cg_job``
     - 986
     - 117 of 117
   * - ``cg_window``
     - 680
     - 15 of 15
   * - ``cg_size``
     - 1,229
     - 62 of 62
   * - ``cg_verdict``
     - 1,294
     - 23 of 23
   * - ``cg_alarm``
     - 113
     - 12 of 12
   * - ``cg_recovery``
     - 405
     - 10 of 10

The run before it, on ``4652d9c`` (before the store beat queue of mld_saf and
the pixel-run count of the planner were mended and before the checkers were
bound at the top level), took 70 minutes for 137 tests and met the target as
well. top_stq_halt_rd_open, added after ``c4c7943``, was not part of the run.
