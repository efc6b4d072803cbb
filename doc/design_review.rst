Design review
=============

The plan was reviewed before design by working concrete cases through it:
ordinary operation, limits, errors and mode changes, and the budgets. Each
row gives the failing case, its severity, the fix, and the test or run that
covers it. A row whose test does not exist yet says so, and a test or run
outside ``make test`` is named with the target that runs it.

.. list-table::
   :header-rows: 1
   :widths: 3 40 8 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A BF16 tile with K = 64 and values in (-1,1): signed magnitude rows and columns could sum to nearly zero (exactly zero with +-0.5 weights and zero row sums) while rounding errors did not, so healthy columns failed and could be committed.
     - serious
     - The magnitude row uses ``|b|`` in every PE, the magnitude column uses ``|a|``, and the two are compared one-sided at their corner.
     - model_py (negative B columns, +-0.5 weights with zero row sums, cancelling columns) and ``make falsealarm`` (the same sets on 100,000 tiles of the model, outside ``make test``), and top_ugly and top_ugly_full (cancelling column sums in (-1,1) and (-100,100) in BF16, E4M3 and E5M2 through the design, no retry), which pass. No top-level test has all-negative B columns or +-0.5 weights. ``make falsealarm-rtl`` (outside ``make test``) takes cancelling A columns and B rows of zero sum through the reduced design, and it has not run since the GEMM path changed (README, known issues).
   * - 2
     - BF16 products near 2^-150 round on the subnormal grid, so the error exceeds any relative bound. A healthy column was located, its witness failed again, and healthy columns were committed until the fatal limit.
     - serious
     - The threshold has the absolute term ``n * 2^-149``. The count of ``n`` was corrected in doc/numerics.rst to cover every subnormal MAC.
     - model_py (subnormal counterexample), ``make falsealarm`` (tiny values, outside ``make test``), and top_tiny_products (BF16 A between 2^-32 and 2^-16 against B columns with exponent fields of at most 2, so products lie near 2^-150, in one column, a second-stripe column, the last column and every column, with FP32 and BF16 output), which passes bit-exact with no retry, transient or repair at both sizes (top_tiny_products_full in ``make test-full``).
   * - 3
     - A permanent data-column fault: the witness failed as intended, but its failure counted against the retry, so every permanent repair ended fatal, and a committed column kept failing later tiles.
     - serious
     - Role and observer columns are kept apart. Release depends on role columns only, observers are evidence for mld_rcv, and committed columns are masked from every check.
     - model_py (permanent and transient repair at job level) and top_repair and top_repair_full (stuck data column, one-tile transient, and the spare stuck until its mirror check fails, through the design), which pass. top_repair_full runs in ``make test-full``.
   * - 4
     - A stuck weight register corrupts data and check rows alike, so the column check passes and only row checks fail. The fault was unlocated and fatal instead of repaired.
     - serious
     - Each pass carries a weight check row, compared per column with the mld_cse weight sum, and a magnitude weight check row on the weights' absolute values, compared with the mld_cse weight magnitude sum, so that a stuck magnitude bit cannot cancel over the passes of a tile.
     - model_py (weight fault through the column hook, and a stuck weight bit whose errors cancel on the weight check row) and top_weight_stuck (K of six passes) and top_weight_stuck_one_pass, which pass with the column repaired. Both hold one weight bit of one PE. No test holds a buffer-select bit or a weight remap multiplexer output stuck, so the location and repair of those faults is not shown.
   * - 5
     - An SLVERR on the last store of job J while J+1 prefetched freed J+1's buffers, and J+1 reported success on overwritten data. A DECERR on J+1 aborted J instead.
     - serious
     - Loads, stores, tiles and buffers carry a job tag, an error ends its own job only, and status and tail advance in ring order.
     - top_bus_errors (SLVERR on J's last store while J+1 prefetches, DECERR on J+1's load while J computes, bad CRC on J+1 while J stores, each job with its own code) and top_desc_errors (every validator code), which pass with the write-time check on every W beat.
   * - 6
     - A double-bit error in an A buffer word entered before the checksum tap, so every check passed and the tile was written silently. The same holds for staging, bias, scale and residual reads.
     - serious
     - Every scratchpad read carries per-lane poison, and poison on an operand or parameter read ends the job with POISON before any store. A store burst's AW is issued only when all of its staging beats have been read and none is poisoned.
     - top_poison and top_poison_full (``make test-full``) force the poison flag on lane 0 of the first A, B, parameter and staging read response, and top_scrub_poison flips two bits of a stored operand word, which mld_feed or the scrubber reads first. They pass. Each job ends with POISON and the next job runs normally, and top_poison also requires that no byte of C is written and no retry is counted. After the poisoned staging read top_poison allows the non-fatal alarm (cause 0x10, because the announced beats of the held store are never sent) but does not check it.
   * - 7
     - A store beat-count mismatch was sent to retry after release, when the inputs were already freed, so the retry used another tile's weights.
     - serious
     - A store count mismatch ends the job with STCOUNT and raises the non-fatal alarm. It is never retried.
     - top_stcount (one W beat of a C store hidden from the port). It passes: the job ends with STCOUNT without a retry and raises the non-fatal alarm with cause 0x10, and the next job runs normally.
   * - 8
     - M_t = 256 with three or five check rows needs 259 to 261 accumulator rows, so check rows overwrote data rows.
     - serious
     - The accumulator holds at least 261 rows.
     - top_perf_256 (256x256x256 INT8 at M_t = 256, bit-exact), which passes. The BF16 GEMM with M = 256 reaches M_t = 256 only at the full size, in top_gemm_bf16_full (``make test-full``). In the reduced build top_gemm_bf16 runs it at M_t = 32.
   * - 9
     - FP32 running sums in mld_cse and mld_chk need about 4.6 ns per add against a 2.5 ns cycle.
     - serious
     - Four interleaved partial sums by index modulo 4, combined in a fixed order, which the model repeats and kappa counts.
     - ``make synth-time-cse`` and ``make synth-time-chk`` (both units timed whole from their full-size block netlists, no negative slack), outside ``make test``. ``make synth`` has not run as a whole. The FP check values are compared bit-exact by feed_unit and feed_full (weight sums of mld_cse against the feed model), by chk_unit and chk_full (every dump word of mld_chk against an independent generator), and by top_faultmap and top_dump_spacing (dump words against the C model). model_py checks the model side.
   * - 10
     - The 256x256x256 INT8 GEMM waited for the whole A block before its first pass and reached 82% of peak against 85%.
     - serious
     - Readiness is counted per K-slice and the first loads are B slice 0 then A slice 0.
     - top_perf_256, which passes. Each job starts from an idle engine and takes 18,287 cycles (89.6% of peak) with check rows and 18,115 and 18,123 without, so checking costs 0.93% (commit ``a2a4d34``).
   * - 11
     - Retrying the last tile of a job costs the verdict latency plus the weight reload, above 100 cycles with nothing in flight behind it.
     - serious
     - Tile time is measured from a tile's first row to its verdict, so a retry costs its own tile time plus the decision and reload.
     - top_repair_cost_full in ``make test-full`` (stuck data column from the first, a middle and the last tile of a six-tile job). The test passes. A fault from tile 3 costs 652 cycles and from tile 5 615, against 781. With the fault from the first tile, tiles 0 and 1 both run again and cost 1,052 against 1,660 (commit ``4e9e77a94f0d``). Tiles issued after the commit run once at the fault-free rate.
   * - 12
     - Raw FP32 output or a residual add slowed mld_vpu, so the fixed-latency verdict released a store before the tile was written and checked.
     - serious
     - Release waits for both the verdict and the mld_vpu tile-end record.
     - top_lane_mismatch and top_lane_mismatch_full (raw FP32 output with memory backpressure, a lane mismatch forced on one tile end) pass: the tile runs once more and is written once, bit-exact. top_lane_mismatch_full runs in ``make test-full``. The residual add is covered by top_residual (raw FP32 residual jobs whose residual reads meet the loads of later jobs), top_residual_fault and vpu_unit. No test forces a lane mismatch on a residual job.
   * - 13
     - Passes shorter than about 94 rows (M_t = 30, K = 96) reloaded the shadow weights while skewed rows of the previous pass still read them.
     - serious
     - Weights travel down each column at the data skew and are inserted only after the old pass has left row 0. Passes under 32 rows leave bubbles.
     - top_small_tiles and top_small_tiles_full (BF16 M 30, K 96, N 30, and two pairs of 60x60x60 BF16 jobs back to back), which pass. top_small_tiles_full runs in ``make test-full``.
   * - 14
     - make pnr at 8x11 is about 300,000 cells, ten times what routes in an hour.
     - serious
     - make pnr runs unit by unit, with mld_pea by its column module.
     - ``make pnr``, outside ``make test``, which fails because not every unit routes (README, known issues). The units that pass, each with its ``make pnr-<unit>`` run, are in the layout table of README.md.
   * - 15
     - A transient in tile T held T's B stripe, and with two B slots the next stripe waited about 560 cycles.
     - minor
     - B holds three stripes where they fit.
     - top_transient_cost_full in ``make test-full`` (bit 20 of one column flipped in four rows of the first tile of a 256x256x256 INT8 GEMM, then in one row, compared with the same job without the fault), which passes. Each fault costs the job 2,080 cycles (one tile time plus 100 is 2,528) and counts one retry and one transient (commits ``4e9e77a94f0d`` and ``8dd71ae``).
   * - 16
     - A permanent double-bit defect in one accumulator lane was unlocated and fatal.
     - minor
     - An accumulator double-bit error fails its lane's physical column as a located fault.
     - top_acc_dbe (two data bits of one accumulator lane inverted on every read: located, committed, bit-exact, then jobs on the repaired map without a retry).
   * - 17
     - The wide PE's FP32 add with a 32-bit product significand does not fit two cycles at 400 MHz.
     - minor
     - Budgets assume L = 3.
     - ``make syn-units`` (one wide PE with L = 3 at 2.5 ns, +430.1 ps at the slow corner before placement, commit ``a2a4d34``), and ``make synth-pea_col_wide`` and ``make synth-pea_col_mag`` on the full-size wide array columns, which have positive slack (README, Measured results). All three run outside ``make test``.
   * - 18
     - A single 512-bit VPU port halves the last pass for raw 32-bit output or a residual add.
     - minor
     - mld_vpu has separate 512-bit read and write ports, and the raw output rate is specified.
     - top_raw_perf_full in ``make test-full`` (256x256x256 INT8 with INT8 and with raw INT32 output, the raw job at most one cycle per output row slower), which passes: 19,519 cycles with raw output against 19,837 with INT8 output (commit ``8dd71ae``).
   * - 19
     - 100,000 FP tiles on a softfloat model take 9 to 22 minutes, too long for CI.
     - minor
     - The model uses the host fused multiply-add, compared with softfloat on a sample, and the full run has its own target.
     - model_py (12,000 sampled MACs against softfloat) and ``make falsealarm``, outside ``make test``.
   * - 20
     - With two committed columns, 31-wide stripes straddle the 32-element blocks and store bases are unaligned.
     - minor
     - mld_feed assembles weight rows from two blocks, mld_vpu rotates lanes into block position, and stores use byte strobes.
     - top_fmap_n256 (two committed data columns, then a data and a wide column, N = 256 with INT8, raw INT32, BF16 and E4M3 output, every C byte checked as it is written and written once), which passes at both sizes (top_fmap_n256_full in ``make test-full``).
   * - 21
     - The 2x2 acceptance needs the checksum column and row, which no port or register showed.
     - minor
     - A descriptor flag stores each tile's checksum column, recombined checksum row and magnitudes beside the result.
     - model_py and model_dpi (41, 93, 62, 72, 134 through the dump area), and top_smoke_2x2, which passes. C holds 19, 22, 43, 50 with and without the dump flag, and the dump record holds 41, 93, 62, 72 and the corner 134.
   * - 22
     - A fault that turns a finite result into infinity or NaN would be released as a data exception.
     - serious
     - A non-finite result fails its column unless mld_cse saw a non-finite operand or the magnitude allows overflow.
     - chk_unit (infinity from a fault in one data lane is located, infinity from an operand is a data exception), and the rule in the model.
   * - 23
     - The two-bank accumulator falls one write behind per middle pass when a pass has an odd number of rows.
     - serious
     - mld_feed follows a pass with an odd row count by one idle slot.
     - acc_unit (a 258-row tile over 24 passes, with an assertion that the write queue never overflows), the mld_feed bound assertion that consecutive rows alternate banks, and top_gemm_int8, top_gemm_bf16 and top_gemm_fp8 (M, N and K of 30, 34 and 38).
   * - 24
     - The depthwise check uses the same faulty filter weight as the data, so a weight fault passes it.
     - serious
     - A pixel of ones is sent through every lane and compared with the filter tap sum formed outside the lane.
     - vpu_unit (ones-pixel check with a faulty lane weight) and top_dw (depthwise jobs bit-exact with the check on). top_dw_lane_fault forces a lane fault on the window stream and expects the job to end fatal with no byte of its tiles written, and top_dw_lane_fault_full does the same in ``make test-full``.
   * - 25
     - An even number of stuck sign bits in one INT8 column cancels modulo 2^32 and is unlocatable.
     - serious
     - INT column checks use sign-extended 40-bit column sums.
     - chk_unit (A column [-1, -1, 3], B = [1], bit 31 stuck at 0 in one data lane is located) and model_py.
   * - 26
     - Two faults among the three wide columns leave no wide column for the checksum.
     - serious
     - Physical column 31 is wide, and columns 31 and 32 also take logical column p+1.
     - rcv_unit (every map of up to two faulty columns, wide pairs included, against an independent enumeration), pea_unit (every remap select, p+1 included), model_py, and top_repair_columns and top_repair_columns_full (the checksum column, then the spare, the second in ``make test-full``), which pass. Both columns are committed, C is bit-exact, and status word 4 (tiles released) equals the model's.

Rebuilt depthwise check
-----------------------

The depthwise check was reviewed again after the window sums moved into a
register file in mld_cse, the row-end work of the window checks moved into
one walk in mld_vpu, ``cse_win_ready`` began to take FP data beats at most
every second cycle, and checked rows shorter than the walk began to wait
before their check pixels. Each case below was first worked through
doc/feed.rst, doc/vpu.rst and doc/conv.rst and then run at the top level,
with the expected bytes and status words from the C model.

The fault-free tests of this review also watch the window stream and fail
when one of the following rules is broken.

* No check-pixel tap is taken within ``DCOLS + 8`` cycles of the last tap of
  the checked row before it.
* mld_cse never takes FP data beats in two consecutive cycles.
* mld_cse takes exactly one data beat per tap of every data pixel of every
  checked tile (``feed_cse_win_valid`` with ``cse_win_ready``).

No case fails in the design. Three statements in the documents were wrong or
ambiguous (rows 14 to 16), and they are corrected. The tests are in
``dv/top/mld_top_rcase_dw_review.svh``. They run in ``make test`` at the
reduced size, and those whose names end in ``_full`` run in
``make test-full``. The two fault tests (top_dw_review_pair_rows and
top_dw_review_dexc_same_lane, rows 10 to 13) use the window stream force and
are registered at the reduced size only, so they have not run at the full
size.

.. list-table::
   :header-rows: 1
   :widths: 3 40 8 30 25

   * - #
     - Case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Rows that meet on the same state: ten jobs rung together, depthwise rows of one to four pixels with 1x1, 1x3, 3x1 and 3x3 kernels (stride 2 and dilation 2 in one of them) in INT8, BF16, E4M3 and E5M2, with a max and an average pooling tile between them.
     - none
     - None needed. Every job is bit-exact with no retry. At the full size 31 of the 40 checked rows wait for the walk, and no check tap comes early.
     - top_dw_review_meet, top_dw_review_meet_full (pass)
   * - 2
     - The last row of a tile while the next job's tile, of three lanes and another width, already streams. A NaN in the last row, in the last walked lane (BF16) and in the first (E4M3), and jobs without check rows between checked ones.
     - none
     - None needed. The data exception is counted for its own job only (status word 6 is 1 for the two jobs with the NaN and 0 for the other six).
     - top_dw_review_tile_meet (pass)
   * - 3
     - Stride 2, dilation 2 and asymmetric padding at both edges, output rows in which a tap reads only padding, layers whose first and last rows and whole tiles lie in the padding (padding 5 to 7), and 33 channels, which leave a last channel group of one lane.
     - none
     - None needed. Every job is bit-exact with no retry.
     - top_dw_review_edges (pass)
   * - 4
     - INT8 window sums at the end of the 16-bit range. Every pixel of lane 0 reads -128 against a weight of -128, so a row of 256 pixels sums to exactly -2^15.
     - none
     - None needed. The reduced scratchpad cannot hold a row of 256 pixels (FOOTPRINT), so the reduced test runs 128 pixels and only the full size reaches -2^15. Both are bit-exact with no retry.
     - top_dw_review_int8_bound, top_dw_review_int8_bound_full (pass)
   * - 5
     - Finite BF16 inputs whose window sums overflow: +1.5*2^127 and -1.5*2^127 in neighbouring pixels (plain sum zero, absolute sum rounded up to infinity), and the largest BF16 value twice in one phase. Every data pixel stays finite.
     - none
     - None needed. The row is a data exception as the model predicts, without a retry.
     - top_dw_review_sum_overflow (pass)
   * - 6
     - A slow store (port ready on a quarter of the cycles, raw 32-bit output with two writes per row), so that the result queue holds the data pixels while mld_cse combines and the walk runs.
     - none
     - None needed. 11 of 38 checked rows meet the walk bound exactly, and no check tap comes early.
     - top_dw_review_backpressure (pass)
   * - 7
     - Two committed columns in the fault map, so that window tiles are ``DCOLS - 1`` lanes wide (7 in the reduced build, 31 at the full size), with 7, 14, 16 and 33 channels and a max pooling tile.
     - none
     - None needed. mld_cse takes the data beats of the narrowed stripes and every job is bit-exact.
     - top_dw_review_narrowed (pass)
   * - 8
     - Random short layers: 12 groups of four jobs rung together, with random kernels, strides, dilations, paddings, formats and channel counts, pooling jobs and jobs without check rows, and a slow store in every third group.
     - none
     - None needed. The seed of the test passes, and so do seeds 11 to 22, run by hand.
     - top_dw_review_sweep (pass)
   * - 9
     - Reset while a checked row is in flight (INT8 1x1 of width 3, BF16 3x3 of width 5, INT8 3x3 of width 9), then the same layer again.
     - none
     - None needed. Every byte that the interrupted job stored is a result, and the layer that follows is bit-exact with no retry.
     - top_dw_review_reset (pass)
   * - 10
     - Bits 20 and 21 of one lane held at one on one row only, which the stream parity misses: lane 0 and the last lane, the first and middle rows of 24-row layers, 1x1 rows of one and two pixels and 3x3 rows, INT8 and BF16.
     - none
     - None needed. The tile fails once, the retry passes and one transient is counted.
     - top_dw_review_pair_rows (pass)
   * - 11
     - The same fault on the last lane of the last row of a one-tile job, with a job of three lanes behind it, so that the walk reaches the lane while the next tile streams.
     - none
     - None needed. Only the first job's tile is retried, and the job behind it is bit-exact.
     - top_dw_review_pair_rows (pass)
   * - 12
     - The same fault on the last lane of a narrowed tile (lane ``DCOLS - 2``), and on lane ``DCOLS - 1``, which lies outside it.
     - none
     - None needed. The first fails once and passes its retry, the second is never counted.
     - top_dw_review_pair_rows (pass)
   * - 13
     - A NaN and the held lane pair in the same lane of a one-row BF16 tile. The lane's other inputs are zero, so that every transfer of the lane passes the stream parity, and the identity of the only row is not evaluable.
     - none
     - None needed. The ones pixel still fails the lane, the tile fails twice, the job ends FATAL and no output byte is stored.
     - top_dw_review_dexc_same_lane (pass)
   * - 14
     - The known-issues list of README.md said that at the full size a 1x1 INT8 row does not wait for the walk behind the 14-cycle wait of mld_cse. The check tap of such a row comes ``OW + 15`` cycles after the row before (measured at the reduced size for widths 1 to 16), against the bound of 40, so rows of 1, 4, 8 and 16 pixels still wait 24, 21, 17 and 9 cycles. Rows of 24 and 30 pixels do not wait.
     - minor
     - The line now says that such rows of 16 pixels or less still wait, and the figures for short rows are in the known-issues list.
     - top_dw_review_walk_wait_full in ``make test-full`` (every row after the first at the bound for widths 1 to 16), top_dw_review_walk_wait (pass)
   * - 15
     - doc/feed.rst said that an INT8 window sum of at most 256 pixels stays below 2^15 in magnitude. A row of 256 pixels of -128 sums to -2^15.
     - minor
     - The sum still fits the 16-bit signed integer, so only the sentence was wrong. It now says at most 2^15 in magnitude.
     - top_dw_review_int8_bound_full (pass)
   * - 16
     - doc/feed.rst said that the combine takes, for every tap, the plain sums first and then the absolute sums, and also that the stream, which reads all plain sums before any absolute sum, reads the sums in the order in which they are formed. Both hold only if the plain sums of all taps are combined before any absolute sum, but the first sentence reads as plain and absolute sums taken by turns.
     - minor
     - The sentence now says that the plain sums of every tap are combined before the absolute sums, which is the order of mld_cse_win.
     - no test of its own, because the order is internal to mld_cse. The waits of ``test-feed_win`` depend on it.

The budgets of doc/vpu.rst and doc/conv.rst were recomputed and agree. The
last lane is compared ``DCOLS + 16`` cycles after the row's last tap, and a
check pixel taken ``DCOLS + 8`` cycles after that tap leaves its MAC in the
same cycle, so the bound has no spare cycle and rests on the bound assertion
that no check result is loaded while the walk still needs it. The verdict
comes ``DCOLS + 22`` cycles after the last tap (54 and 30). The threshold of
doc/conv.rst covers the roundings of both sides. In the subnormal range the
two sides round at most ``T * (2*OW + 4) + OW + 3`` times, each by at most
2^-150, which ``n_dw * 2^-149`` exceeds for every ``T`` and ``OW``.

Checker walk, recovery and store paths
--------------------------------------

The shared tile-end walk of mld_chk, the own-map witness runs and the release
hold of mld_rcv, the store staging banks of mld_dma and the store beat queue
of mld_saf were reviewed on commit ``406d1aa`` from doc/chk.rst, doc/pea.rst,
doc/rcv.rst, doc/cmd.rst, doc/dma.rst and doc/saf.rst. The RTL was not read
and no test was added. A case that holds cites the section that gives its
rule, and a test is named only where its description in dv/top/README.rst,
doc/verification.rst or the Verification section of the unit's page states
that case. ``make test-dma_unit`` was run once on ``406d1aa`` for the store
rate of row 13.

No case is shown to fail in the design, because no test was run against the
open rows. Rows 2, 3, 7 to 12, 14, 15 and 18 to 21 are open. Row 8 is
serious, because doc/rcv.rst gives no rule for an abort during a diagnosis.
Rows 10, 11 and 21 repeat items of the known-issues list of README.md.

.. list-table::
   :header-rows: 1
   :widths: 3 40 8 30 25

   * - #
     - Case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Checked INT and FP tiles back to back, with a tile without check rows, a depthwise tile, a pooling tile and dumped tiles between them.
     - none
     - None needed. Checked tiles take the two snapshot banks in turn, a tile with ``CHKEN`` 0 takes no snapshot, a window tile takes no rows, and every verdict leaves ``DCOLS + 16`` cycles after the tile's last row (doc/chk.rst, Tile plan and Tile end).
     - chk_unit and chk_full (every verdict field and the verdict latency, tiles back to back, tiles around a depthwise and a pooling tile, dumped tiles), with the mld_saf slot shadow run beside the checker in chk_unit (doc/verification.rst, Planted test bugs)
   * - 2
     - Three checked tiles of one pass with one data row and four INT check rows each (``M_t`` 1, K at most ``ROWS``, several stripes), which give the closest ends of two tiles on one bank.
     - minor
     - Open. doc/chk.rst derives ends ``ROWS + 5`` apart (37 and 13) against ``PCOLS`` (35 and 11). Rule 1 of doc/pea.rst (Weight loading) notes that a load sent in the cycle in which the last reader enters is still safe, and with such a load the ends are ``ROWS + 4`` apart (36 and 12). The walk still holds, with one spare cycle instead of two. doc/chk.rst should name the form of rule 1 that its bound assumes.
     - ``walk_not_cut`` in every top-level test and random seed (README, known issues). No test is described as running this case, and the bound is not proven.
   * - 3
     - Reset while a bank is walked, and tiles of an aborted job that are already in the array.
     - minor
     - Open. Aborted tiles run to their end (doc/saf.rst, Abort drain), so their banks are walked and their slots drain in mld_rcv (doc/rcv.rst, Poison and abort). doc/chk.rst gives no reset state for the bank select, the walk select or the result vector, so the reset rests on the tests. The page should list the registers that reset.
     - top_reset (reset during compute, then a job), rcv_unit (abort of one job while its tiles run, with a played checker), ``make gls-chk`` (reset check on the netlist, outside ``make test``, README known issues)
   * - 4
     - The cost of the walk in latency and timing.
     - none
     - None needed. The verdict comes 48 and 24 cycles after the last row, and the performance and repair cost figures were measured on designs with the walk (commits ``a2a4d34`` and ``4e9e77a94f0d``).
     - top_perf_256, top_repair_cost_full (``make test-full``), ``make synth-chk_shell`` and ``make synth-time-chk`` (+110.5 ps, README, Measured results)
   * - 5
     - A diagnosis that would narrow the map (one committed column and a new one, or two new columns on an empty map), whose own-map witness run fails again, passes, or fails on a column outside ``F``, or is itself the third run.
     - none
     - None needed. doc/rcv.rst (Recovery decisions) gives each outcome: a commit and a run with ``ATT`` 2 and its tail run, one transient with the map unchanged, or a located failure of a second run after the commits.
     - rcv_unit (the own-map cases), model_recover, top_two_columns, top_witness_past_ncols, top_rcv_spare_bit5, top_rand_stuck_witness_zero, top_rand_column_paths
   * - 6
     - A new tile offered in the decision cycle of a narrowing diagnosis, a tile already held in the issue register, a dumped tile whose diagnosis narrows the map, and counter pulses of two tags.
     - none
     - None needed. States 2 and 4 hold new tiles back, a tile taken in the decision cycle counts as taken before the diagnosis, a dumped tile waits for ``chk_dump_busy``, and each pulse carries the tag of the decided tile (doc/rcv.rst).
     - rcv_unit (the decision-cycle tile with retries 2 and 1 by tag, the held issue register, dumped tiles with a second permanent column), top_two_columns. No top-level test runs an own-map witness run beside a second job.
   * - 7
     - A transient on a second column of a BF16 tile that also holds a NaN in another column's B operand, so that its own-map witness run has class data exception.
     - minor
     - Open. The run commits every column of ``F`` (doc/rcv.rst, Recovery decisions), although the suspect's own checks can all have been evaluated and passed, so a healthy column is spent and the map narrows. The reason given, that the role checks of ``F`` were not all evaluated, cannot be seen in the verdict, because ``chk_vrd_obs_eval`` covers observer columns only. Either the verdict gets an evaluated mask of the role columns, or doc/rcv.rst says that the tile's class alone decides.
     - model_recover (an own-map witness run with a data exception commits its suspects). No top-level test.
   * - 8
     - A read error, a poisoned read or a watchdog expiry on the job whose tile holds a witness retry or an own-map witness run, in ``rcv_state`` 1 to 4, while passing runs of the other tag are held behind it.
     - serious
     - Open, undefined. doc/rcv.rst frees a waiting slot of the aborted tag at once and drains a running one, but it does not say whether the diagnosis ends, whether the columns of ``F`` are committed, cleared or kept under diagnosis, or when the held runs of the other tag are decided. ``fsm_cancel`` feeds the shadow copy with no rule given. If the state stayed at 2, no new tile of either tag would be taken. doc/rcv.rst needs the rule, and rcv_unit needs the case.
     - no test. rcv_unit aborts a job while its tiles run, without a diagnosis.
   * - 9
     - A failed own-map witness run that is run again at its verdict.
     - minor
     - Open. doc/rcv.rst says that a failed own-map witness run that is run again on the new map waits for all three results, while doc/verification.rst (Sweep results) names a design with the early own-map rerun in a free slot (commit ``f95ef15``, which changed only ``mld_rcv.v``). The page does not say which outcomes are decided at the verdict, and the README says that the path is never exercised in rcv_unit. doc/rcv.rst should name them, and rcv_unit needs a case for each.
     - the random sweep of seeds 3400 to 3481 without 3478 (81 of 81 on that design, doc/verification.rst) and the later sweeps. No directed test.
   * - 10
     - Four busy slots: a located failure waits for a free slot while passing runs that used its columns are held in the others.
     - minor
     - Open (README, known issues). A failed run with no free slot waits for its three results and is then decided (doc/rcv.rst, Recovery decisions), so its diagnosis starts once its tile end is in. That holds only if mld_vpu never waits for a release before it ends a tile, and no page states it. doc/vpu.rst should.
     - no directed test. The top-level tests and random seeds only.
   * - 11
     - A passing run that used a column of a third-column witness run.
     - minor
     - Open (README, known issues). The run is not held, so a FATAL job can store a tile whose error lies below the FP check bound.
     - top_rand_third_column_beside (seed 3136), whose write check accepts those values
   * - 12
     - The cost of a narrowing repair: a second column stuck from the middle of a job.
     - minor
     - Open, undefined. The recovery cost of doc/rcv.rst requires that tiles issued after the last retried verdict run once at the fault-free rate. After a narrowing commit every later full-width tile of the job takes a narrowed run and a tail run (doc/rcv.rst, Tile map, and README, known issues), and new tiles wait from the decision to the witness verdict, so the rule cannot be met as written. doc/rcv.rst should say how such a repair is judged.
     - no test. top_repair_cost_full measures a first column only.
   * - 13
     - A stream of 16-beat store bursts at one beat per cycle that starts in either phase of the banks, and the rate with slow write responses.
     - none
     - None needed. The banks write and read on alternate cycles in opposite phases, and a beat that arrives in its bank's read phase is held for one cycle (doc/dma.rst, Stores). ``make test-dma_unit`` on ``406d1aa`` gives 1.000 beats per cycle for a store of 1,024 beats, 0.616 with 200-cycle write responses and 17 bursts for a tile image of 256 rows, as on ``a2a4d34``.
     - dma_unit, with the bank rules of ``mld_dma_chk.sv`` asserted there and in every top-level test. No proof states them (README, known issues).
   * - 14
     - A one-beat burst after beats that still wait in the banks, and a run of one-beat bursts.
     - minor
     - Open. The W channel waits for its flop queue (doc/dma.rst, Stores), which mends the fault of seeds 6416 and 6437. doc/dma.rst does not say whether beats are even or odd along the staging stream or within each burst, nor whether the 32 beats count the flop queue and the hold register. Counted within a burst, a run of one-beat bursts would fill the even bank alone, which holds 16. The page should give both rules. The bank rules listed for ``mld_dma_chk.sv`` bound the whole buffer, not each bank.
     - top_rand_staging_lag_pool (its registered seed only, README, known issues), dma_unit
   * - 15
     - A poisoned staging beat, and a write error or abort on one tag while bursts of the other tag are staged behind it.
     - minor
     - Open. The poisoned burst gets no AW, the tag halts, its open bursts drain and the W job queue carries a drop flag for discarded beats (doc/dma.rst, Stores, Errors and Shadow state). The page does not say whether the staging reads of a burst that is half read at the halt are completed, which the discard depends on. It should.
     - dma_unit (poisoned staging data, SLVERR and DECERR, abort), top_poison (no byte of C after a poisoned staging read), top_stq_halt_wr_first, top_stq_halt_wr_later, top_stq_halt_rd_open (beats of the second job at the port before the drain ends), ``proof-dma_slots``
   * - 16
     - Reset in the middle of a store, and the area and timing of the banks.
     - none
     - None needed. ``w_state`` resets to zero with WLAST low (doc/dma.rst, Shadow state). mld_dma with the banks has positive slack at the full size on ``80c3c83a32f3``, and mld_dma_stage passes its layout on ``80c3c83`` (README).
     - dma_unit (reset in mid-traffic, W registers checked after reset), top_reset (reset during stores), and outside ``make test`` ``make gls-dma`` on ``0d50f8a``, ``make synth-dma`` and ``make pnr-dma_stage``
   * - 17
     - Stores of both tags whose W beats interleave, with reports in any order and a status write after them.
     - none
     - None needed. Each burst goes at its issue to the oldest entry that takes bursts, each W beat to the oldest burst that has not ended, and an entry leaves at its report (doc/saf.rst, Store beat count). mld_cmd keeps at most seven stores open, counts dropped stores until ``dma_abort_done`` and starts a status write only with no store open (doc/cmd.rst, Loads, tiles and stores), so eight entries suffice.
     - saf_unit (the store cases, eight stores filling every entry), every top-level test with stores, which fails on an alarm it does not expect
   * - 18
     - The bursts of two store transfers issued in another order than their announcements.
     - minor
     - Open. The attribution is right only if mld_dma issues the bursts of its stores transfer by transfer in the order in which it took them. doc/cmd.rst gives the announcements in that order, but doc/dma.rst, which runs up to four transfers per direction, gives no burst order, and doc/saf.rst speaks of bursts of two tags that interleave. doc/dma.rst should state the order, and a bound assertion should check it.
     - saf_unit (a burst from another transfer slot raises 0x11), top_stq_halt_wr_first and the other top_stq_halt tests (two tags)
   * - 19
     - A poisoned staging read.
     - minor
     - Open. doc/saf.rst leaves a store that ended with SLVERR or DECERR out of the compare, but not one that ended with POISON, so the short report raises the non-fatal alarm with cause 0x10 for a scratchpad double-bit error. Either POISON completions are left out as well, or doc/saf.rst states that the alarm is intended.
     - top_poison, which allows the alarm and does not check it (row 6 of the first table). Its result in doc/verification.rst gives the alarm, with no commit.
   * - 20
     - The W beat that carries WLAST hidden from the port.
     - minor
     - Open. doc/saf.rst ends a burst on WLAST, so that a lost beat leaves only its own store short. A lost last beat leaves its burst open instead, the next burst's beats count into it, and every later burst is counted one place behind, because doc/saf.rst gives no point at which the count catches up. The next store, which can belong to the other tag, fails its compare and its job ends with STCOUNT. A burst should also end at its AXI length and raise 0x11 when WLAST is missing, or the page should state the case.
     - no test. top_stcount hides one W beat without saying which, and no test hides a last beat on purpose.
   * - 21
     - A store that mld_dma refuses with ALIGN or XF_WINDOW, which no valid descriptor reaches, and a status beat that reaches the port before its announcement.
     - minor
     - Open (README, known issues). doc/dma.rst says that the first error of a tag halts it and lists refusals among the errors, while doc/saf.rst stops a tag only on read and write errors, poison and aborts, so the pages disagree on whether the entry closes. By the README it stays open, and a burst of the other tag issued before the abort is given to it. No page gives the cycles from the take of a status write to its beat, which doc/saf.rst needs after the announcement.
     - dma_unit (window and alignment refusals, without the beat count), saf_unit (a status write issued before its announcement, its beat after it). No test sends the beat earlier.
   * - 22
     - Halted, stopped and aborted tags: a write error on one tag while the other stores, a read error on a job whose earlier stores are queued, and a watchdog abort during stores.
     - none
     - None needed. An entry closes when its tag stops, bursts issued before the stop count into it, a store that ended with a write error is not compared, and the other entries of the tag leave at ``dma_abort_done`` (doc/saf.rst, Store beat count).
     - top_stq_halt_wr_first, top_stq_halt_wr_later, top_stq_halt_rd, top_stq_halt_rd_open, top_stq_halt_wdog, saf_unit (halted and stopped tags), top_stcount (one W beat hidden: STCOUNT and cause 0x10)
   * - 23
     - The area and timing of the rebuilt store beat queue.
     - none
     - None needed. mld_saf gives +341.4 ps at 20,783 cells on ``f4ba7f0`` (``make synth-saf``), and its netlist passes the saf testbench with the reset check.
     - ``make synth-saf``, ``make gls-saf`` and ``make gate-level`` on ``f4ba7f0``, outside ``make test`` (README)
