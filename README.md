# Malindang-NPU

Malindang-NPU is a self-checking matrix engine for neural-network inference.
It performs 1,024 INT8, FP8 or BF16 multiply-accumulates per cycle on a
weight-stationary array of 32 rows by 35 columns, with INT32 or FP32
accumulation. Every output tile is checked with a checksum row and column
(algorithm-based fault tolerance) before any byte of it leaves the engine.
A faulty array column is located, retried, and repaired by an equal-place
shift onto a spare column. The engine has a 512 KiB SECDED scratchpad, a
256-bit AXI4 manager port with a DMA, an AXI4-Lite register port, and
alarm outputs for the SoC safety controller. It is written in Verilog-2005
for one 400 MHz clock in ASAP7.

```
 AXI4-Lite --> mld_cmd --(loads, stores, descriptors)--> mld_dma <==> AXI4 256-bit
                 | tiles                                    |
                 v                                          v
 mld_rcv --> mld_feed --rows--> mld_pea --> mld_acc --> mld_chk --verdict--> mld_rcv
               |  ^ check rows     ^ map        |  \--> mld_vpu --> mld_spm (staging)
               v  |                             |
             mld_cse                       mld_saf --> alarms, irq
```

## Features

| Unit | Function |
| --- | --- |
| mld_cmd | descriptor ring, CRC-32 and field validation, job sequencing, planner for GEMM, convolution, depthwise convolution and pooling, AXI4-Lite registers, interrupt |
| mld_dma | AXI4 manager, 256-bit, 2-D and 3-D patterns, back-to-back rows merged into 16-beat bursts, 16 outstanding reads, 8 outstanding writes, per-job window |
| mld_spm | 16 banks of SECDED SRAM, per-bank arbitration, scrubber with double-bit reports routed to the owning job |
| mld_feed | GEMM operand reads, im2col rows for strided and dilated convolution with padding, window stream for depthwise convolution and pooling, format unpacking, edge masks, check rows, skew, weight prefetch |
| mld_cse | checksum and magnitude weights, check rows, per-tile weight sums, window sums for the depthwise check |
| mld_pea | 32 x 35 weight-stationary array, double-buffered weights, remap multiplexers |
| mld_acc | pass accumulation with SECDED, two parity banks of ASAP7 macros |
| mld_chk | row, column, weight and magnitude checks, verdicts |
| mld_rcv | tile table, tile maps, release, retry, witness runs, fault map, per-job counter events |
| mld_vpu | requantization epilogue, residual add, max and average pooling, depthwise convolution with the window-sum identity and per-lane weight checks, window stream parity, rotating check lane, staging writes |
| mld_saf | lockstep shadows of the job sequencer, planner tile issue (with the whole issued tile record), pass sequencer, checker slot sequencing (with the slot counts), recovery machine, post-processor tile end (with the slot counts, bases and tile-end write count) and DMA channels, 31 duplicated handshake valids, element counters, abort-drain bounds of mld_dma and of mld_feed, mld_vpu, mld_rcv and the planner counted from the abort, alarm pairs with first cause and a sticky mask of 54 events |

The specification is in `doc/` (start with `doc/overview.rst` and
`doc/interface.rst`; the window operations are in `doc/conv.rst`). The register header is `sw/mld_regs.h`.

## Build and test

Test command: `make lint test elab mutants proofs`

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size and reduced builds |
| `make test` | unit and top-level tests, compared with the known-issues list below |
| `make test-full` | the full-size top-level tests (about ten minutes with `TEST_JOBS=2`, after a five-minute build), compared with the same list |
| `make elab` | Yosys elaboration, rejecting latches, loops, undriven and multiply driven nets |
| `make syn-units` | Yosys and OpenSTA timing of one narrow PE, one wide PE and one checker lane |
| `make synth` | full-size synthesis and slow-corner timing, block by block (doc/implementation.rst) |
| `make falsealarm` | 100,000 fault-free FP tiles on the reference model |
| `make falsealarm-rtl` | at least 100,000 fault-free FP tiles through the reduced design, in parallel chunks |
| `make test-random-sweep FIRST=a LAST=b N=40` | a range of random seeds from one build, in parallel, with a pass or fail line per seed and a total |
| `make proofs` | the SymbiYosys proofs of doc/verification.rst, failing on any proof that does not pass |
| `make mutants` | the planted test bugs of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test, and the equivalence proofs of `dv/mutants/equivalent.tsv` for rows whose test passes; the run ends with the count of each result |
| `make test-random SEED=7 N=60` | one seed of the random top-level regression (doc/verification.rst) |
| `make coverage` | `make test` with Verilator line and branch coverage, reported per unit |
| `make gls-<unit>` | a unit's reduced ASAP7 netlist from X in Icarus, under its own unit testbench and a reset check (doc/implementation.rst) |

Verilator 5.052, Icarus Verilog, Yosys with slang, SymbiYosys with bitwuzla, eqy, Python 3 with NumPy, ml-dtypes and
softfloatpy are needed. `.ci/run` installs the Python packages into
`build/venv`.

## Measured results

Every figure below was measured on this repository by the make target named
beside it. Targets are the customer's figures.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| 256x256x256 INT8 GEMM, INT8 output, 200-cycle memory | at least 85% of peak (19,275 cycles) | 89.6% (18,287 cycles, the slower of two runs, each from an idle engine) | `make test-top_perf_256` |
| Cost of check rows on the same job | at most 3% | 0.92% (18,287 against 18,120 cycles on average, runs in the order on, off, off, on) | `make test-top_perf_256` |
| 256x256x256 BF16 GEMM, BF16 output | reported only | 71.2% of peak (23,008 cycles) | `make test-top_perf_256` |
| Stuck-at faults detected, one narrow PE, INT8 | at least 99% of dangerous faults | 100% (10,583 of 10,583) | `make faults` |
| Stuck-at faults detected, one narrow PE, BF16 | at least 97% of dangerous faults | 99.83% with below-threshold faults counted as safe, as the reference documents count them; 60.36% of all dangerous faults | `make faults` |
| False alarms in fault-free FP tiles (reference model) | fewer than 1 in 100,000 | 0 in 100,000 | `make falsealarm` |
| Random regression, fresh seeds at the reduced size, 40 jobs each | every seed passes | 81 of 81 on the design as it lands (seeds 3400 to 3481 but 3478, stopped before 200). On the commit before the last mld_rcv change, 86 of 86 (seeds 3200 to 3377 in three ranges); before both testbench fixes, seeds 3000 to 3107 passed 107 of 108, and the failure (seed 3136) was a testbench error (doc/verification.rst) | `make test-random-sweep FIRST=3400 LAST=3599 N=40` |
| Random regression, the 30 seeds that were run first, 40 jobs each | every seed passes | 30 of 30 (seeds 1000 to 1029, on the design before the release hold) | `make test-random-sweep FIRST=1000 LAST=1029 N=40` |
| Random regression, fresh seeds at the full size, 20 jobs each | every seed passes | 5 of 5 (seeds 1710 to 1714, on the commit before the last mld_rcv change, stopped before 1715); none on the design as it lands. Seeds 1700 to 1707 before them passed 7 of 8, and seed 1703 failed on a testbench threshold error | `make test-random-sweep FIRST=1710 LAST=1719 N=20 SIZE=full PAR=2` |
| False alarms in fault-free FP tiles through the reduced design | fewer than 1 in 100,000 | 0 in 100,926 tiles (no retry, transient or repair, every job as the model), run on the commit that added the target, before the planner, dump and recovery fixes of the same day | `make falsealarm-rtl` |
| One patched faulty column: bit-exact, committed, later tiles without retry | as stated | passes at both sizes | `make test-top_repair`, `make test-top_repair_full` |
| Cost of a stuck column to the job at full size | at most one tile time plus 100 cycles per tile run again | 632 and 595 extra cycles against 761 for a fault from a middle or the last tile; 1,048 against 1,620 when the fault starts in the first tile and tiles 0 and 1 run again | `make test-top_repair_cost_full` |
| Cost of a transient in the first tile of the 256x256x256 INT8 GEMM | at most one tile time plus 100 cycles | 2,080 extra cycles against 2,508, unlocated (four rows) and located (one element) | `make test-top_transient_cost_full` |
| Same GEMM with raw INT32 output, as the first job after reset | reported beside INT8 | 19,519 cycles against 19,837 for INT8 output in the same test (M_t 128 and 256) | `make test-top_raw_perf_full` |
| DMA load rate, 200-cycle read latency | 1 beat per cycle | 1.000 | `make test-dma_unit` |
| DMA store rate, 20-cycle write response | 1 beat per cycle | 1.000 (0.616 with a 200-cycle write response); a 256-row tile image leaves in 17 bursts | `make test-dma_unit` |
| Scratchpad feed rate with DMA and post-processor traffic | 1 row per cycle | 0.996 rows per cycle per feed port | `make test-spm_unit` |
| Narrow PE, slow corner, 2.5 ns, before placement | no negative slack | +511 ps | `make syn-units` |
| Wide PE, slow corner, 2.5 ns, before placement | no negative slack | +386 ps | `make syn-units` |
| Full-size blocks, slow corner, before placement (doc/implementation.rst) | no negative slack | 22 of 22 blocks synthesized, all with positive slack (worst +41 ps, checker shell; checker lane +110 ps, mld_acc +156 ps, mld_rcv +850 ps, mld_spm +717 ps, mld_cse shell +742 ps, mld_vpu shell +284 ps, mld_saf +413 ps with its record and count compares, window sum lane +425 ps, window check +339 ps, window MAC +337 ps). Each block was run on the commit doc/implementation.rst gives; the checker figures predate the magnitude weight check comparator, and no block was run again on the merged design | `make synth-<block>` |
| Layout of the units at both corners (doc/implementation.rst) | routed, no DRC, no negative slack | mld_pe_narrow, mld_pe_wide, mld_cse_alane, mld_cse_cstage, mld_vpu_wmac and mld_saf before its shadows pass. mld_rcv and mld_cse_wcol are routed with no DRC and no setup violation but miss hold at the fast corner (-6.1 ps and -1.2 ps). mld_saf with its shadows and mld_pea_col are not routed (table below) | `make pnr-<unit>` |

The layout runs at the reduced size (8 rows by 11 columns, 64 KiB). A unit
is laid out whole when it fits the memory of the machine (about 60,000 cells
in detailed routing), and otherwise by its repeated leaves. Cells are from
`make gls-<unit>` at the reduced size, or from `make synth` where a unit has
not been synthesized at that size.

| Unit | Cells | Laid out | Result |
| --- | --- | --- | --- |
| mld_saf | 19,866 | whole | passed before its shadows were added; with them, the first attempt stopped for time at 4,451 violations after the first detailed-route pass and the second at 2,287 violations at 60% of that pass |
| mld_rcv | 12,361 | whole | routed on the second attempt with no DRC and no setup violation, but fails hold at the fast corner by 6.1 ps (TNS -171.6 ps) on flop-to-output paths |
| mld_pea | 11 columns of about 26,000 | by column (mld_pea_col, ROWS=8) and by PE | mld_pe_narrow and mld_pe_wide pass; mld_pea_col was killed at 2,370 violations when the machine ran out of memory; the shell was not run |
| mld_chk | 476,232 | by leaves | not run, because mld_chk_lane (31,863 cells) is being restructured; the shell was not run |
| mld_vpu | 516,537 in the full-size shell alone | by leaves | mld_vpu_wmac passes; mld_vpu_lane and mld_vpu_wchk are in the unit list but were not run; the shell was not run |
| mld_cse | about 1.31 million at full size | by leaves | mld_cse_alane and mld_cse_cstage pass; mld_cse_wcol is routed with no DRC and no setup violation, but fails hold at the fast corner by 1.2 ps; mld_cse_win_lane was not run; the shell was not run |
| mld_dma | 85,838 | not run | too large to lay out whole, and no leaf split has been made |
| mld_spm | 63,202 | not run | too large to lay out whole, and no leaf split has been made |
| mld_cmd | 60,131 | not run | at the memory limit of the machine, and no leaf split has been made |
| mld_acc | 49,366 | not run | fits the memory, but would take about 100 minutes, and no slot was free |
| mld_feed | 244,926 at full size, not synthesized at the reduced size | not run | too large to lay out whole, and no leaf split has been made |

## Known issues

Each line gives the item and its reason. Tests and planted test bugs listed
here are expected to fail; `make test`, `make test-full` and `make mutants`
report them and fail on any other failure.

Data corruption and targets missed:
- The window stream parity in mld_feed_win has not been synthesized; the mld_feed figure is from an earlier commit.
- BF16 stuck-at detection counted against all dangerous faults is 60.36%; the 97% target is met only with below-threshold faults counted as safe, as the reference documents count them. The campaign covers one narrow PE at one position.
- `test:top_rand_overflow_committed_column`: a fault-free BF16 GEMM whose weight check rows overflow to infinity while its corner stays finite and below 2^127 ends FATAL. mld_chk applies the corner-only rule for non-finite values of doc/chk.rst (FP threshold), so every column whose weight check holds an infinity fails, the tile is unlocated and goes FATAL after its retry. The model applies the rule of doc/numerics.rst (Exceptions), which also exempts a value whose row has a non-finite magnitude column value, and predicts a data exception. The two documents disagree, and neither the design nor the specification has been changed. The test runs a 37x10x120 GEMM to E4M3 with ReLU and a residual, one row of A at 64 and one column of B at 2^122, after a committed column and again on an empty map, and both jobs end FATAL where the model ends NONE. It was built from random seed 1729 at the full size (`make test-random-sweep FIRST=1729 LAST=1729 N=20 SIZE=full`), whose job 12 (M 37, N 34, K 661, a column of B at 2^120) fails the same way on its tile of 5 rows.
- `test:top_rand_overflow_committed_column_full`: the same case at the full size with the seed's column of 2^120 and K 661. It has not run yet.
- `test:top_rand_overflow_committed_replay_full`: replays jobs 10 and 12 of seed 1729 with the seed's own operands. It has not run yet.
- `test:top_rand_overflow_replay_full`: replays job 12 of seed 1729 alone on an empty map. It has not run yet.
- Seed 1729 is the only failure of the last sweep on the design as it lands: `make test-random-sweep` at the reduced size with 40 jobs passed all 200 seeds from 3600 to 3799, and at the full size with 20 jobs passed 9 of the 10 seeds from 1720 to 1729 (doc/verification.rst).

Planted test bugs (table in `dv/mutants/mutants.tsv`):
- Every row of the 46 is killed by its test or proven equivalent, and none is waived. The last whole `make mutants` run, on the commit as it lands with three rows at a time, ended with 41 killed and 5 proven equivalent. An earlier run on a machine loaded about three times over failed because two proofs and two feed_win rows ran past the 300 s limit they then had, and both limits are now 600 s.
- The miter proofs of M31 and M34 start both copies with every register at zero and leave the reset free, so a power-up value that no input sequence reaches before a reset is outside them.
- Rows M43 to M46 are the rows that the draw rules from before the second draw give on that draw's tree. Whether those rules were ever run for that draw is not recorded, so the four rows are a reconstruction.

Features not built or simplified:
- Depthwise convolution and pooling windows are limited to 3x3 (the specification's limit). FP depthwise convolution and FP average pooling take one tap every three cycles, and a depthwise row with check rows waits 14 cycles (1x1) to 27 cycles (3x3) while mld_cse combines the window sums. The depthwise weight store (18,432 flops at full size) and the window sums (73,728 flops) stay in flops, because they take three to four accesses per cycle and single-port macros of the same function are larger (doc/implementation.rst).
- Scratchpad ECC corrections, scrubber reads included, are counted for the job whose tag owns the scratchpad half, so a correction of a word outside a running job's buffers still counts in that job's record. The model does not predict corrections, so top_count_jobs checks the scratchpad case only as at least one in the job with the flipped word and none in the other.
- The window stream parity misses an even number of flipped bits in one lane operand.
- The checker shadow does not compare the column roles, error bound or term count of a slot, and the post-processor shadow does not compare the output format, clip bounds, flags or failing lane of a slot. That `pea_res_valid_dup` survives synthesis as a separate pipeline was not checked in a synthesis run.
- The duplicates of the combinational scratchpad request valids and of `feed_cse_win_valid` are second copies of their requesters' valid terms; no netlist check shows that synthesis keeps them apart from the primaries.
- The drain count of an aborted tag (codes 0x04 to 0x07) ends when a new job of the same tag starts its load, so a tile still held at that point is not reported. A stalled drain is reported at a fixed bound from the abort, 167,936 cycles in the reduced build (368,640 at the full size), which is long against a job because it covers the largest legal job's tag hold twice.
- A status valid and its duplicate stuck together outside a status step write nothing and raise no alarm, but hold back the running job's stores, so that job ends only by its watchdog.
- `make pnr-saf` on mld_saf with its shadows has no routed figures. Its first attempt (commit `323c62ef36d1`) stopped for time after the first detailed-route pass with 4,451 violations. On the design as it lands mld_saf has 5,411 pins, which do not fit the die of 20% utilization (5,268 pin slots), so the second attempt (commit `ba8c2c42cbb3`) ran at 12% with padded cells. It passed clock tree synthesis and global routing (clock slack +471.4 ps) and stopped for time at 60% of the first detailed-route pass with 2,287 violations and 11.6 GB of memory (doc/implementation.rst). The other units' layout figures predate the register-pin port delays.
- top_count_jobs, like the random test and the repair tests, checks a job's retry count only as a range from the model's count to that count plus 4 (the slot count), because the model runs one job at a time and cannot see which tiles run again after a column commit that overlaps their run.
- A passing run is not held while a third-column witness run on one of its columns is out, because doc/rcv.rst holds a run only behind an undecided failure, and a third column is decided when its witness run starts. A FATAL job can therefore store a tile that passed with a stuck bit's error below the FP check bound (random seed 3136, replayed by top_rand_third_column_beside). The write check of a FATAL job accepts, byte by byte, the old value, the result, the fault-free result and the result of the tiles that pass with the fault, not tile by tile. That last value comes from a model run that skips fatal tiles, which covers array jobs with one stuck bit only.
- A passing run is held while a located failure on one of its columns is undecided, and that hold assumes that the tile ends of mld_vpu never wait for a release. Only the top-level tests back that assumption, and a held run can wait hundreds of cycles while the failure waits for a free slot.
- A witness run that passed but used a column of another undecided failure ends its diagnosis and is then decided again as a passing run. Its mirror evidence would be counted twice, but a witness run never has a mirror spare because its map excludes the columns under diagnosis, so no test has such a case.
- mld_rcv runs one diagnosis at a time: a tile that locates other new columns while a witness retry is in flight waits for its decision until that diagnosis ends. mld_rcv.v is 916 lines after its split, about 270 of them ports and declarations. The early decision of a failed run at its verdict is exercised only twice in `test-rcv_unit`, and never for a failed own-map witness run.
- The planner decides the stripe width once at job start, so in a job where the second column is committed each later full-width tile takes a narrowed run and a tail run of up to four columns. It loads B once per job only when every B block of a GEMM or convolution job has its own buffer (depthwise weights are reloaded for every M-tile).
- The magnitude weight check row keeps the errors of one stuck weight bit from cancelling over the passes of a tile, but two faulty weights in one column whose errors have opposite signs can still cancel on both weight check rows, across passes as within one. The extra comparator of every checker lane has not been synthesized, so the mld_chk area and timing figures are from the checker without it.
- In INT mode the magnitude and mirror columns get only the weight check. A fault that makes the magnitude column's own magnitude-row value infinite gives a data exception, not a located fault.
- The DMA has one 256-bit scratchpad port for loads and stores.
- A job rung within about 2,048 cycles of reset waits for the scratchpad clear, so its first row comes about 1,550 cycles later than from an idle engine.
- Only mld_saf (before its shadows), mld_pe_narrow, mld_pe_wide, mld_cse_alane, mld_cse_cstage and mld_vpu_wmac pass their layouts, so `make pnr` fails on the other units. `make pnr-rcv` (commit `897351ffc429`, second attempt) and `make pnr-cse_wcol` (commit `75e8504653da`) route with no DRC, no unrouted net and no setup violation, but miss hold at the fast corner on flop-to-output paths, by 6.1 ps (TNS -171.6 ps) and 1.2 ps (TNS -4.0 ps). The template now repairs hold with 20 ps to spare, and neither unit has been laid out again with it. `make pnr-pea_col` (commit `420f62ea2118`) was killed in its first detailed-route pass (2,370 violations at 70%) when the machine ran out of memory. mld_dma, mld_spm, mld_cmd, mld_acc and mld_feed have not been laid out, and mld_chk_lane, mld_vpu_lane, mld_vpu_wchk and mld_cse_win_lane are in the unit list but have not been run.
- `make coverage` has not run to its end in one pass. On 44 of the tests of `make test` (run with `make coverage-run` two at a time, list in doc/verification.rst), every unit meets 90% of lines and of branches (lowest rtl/saf at 92.8% of lines, with top_saf_drain not run, so mld_saf_drain.v is at 61.5%), after the elaboration-time select functions of mld_pea.v were excluded with their reason. 168 of 241 functional bins are hit, and the report fails on the other 73 (listed in doc/verification.rst). The recovery paths and design figures of these tests were taken before the last mld_vpu split and testbench sampling change, which have not been run with coverage.
- In that coverage run the directed top-level tests not built on the random class sampled no jobs, so the WATCHDOG code and the validator codes of top_desc_errors were not counted. The testbench now turns the job sampling off only while a random batch runs.
- The chk, acc and feed unit tests and fault_smoke build their own testbenches in their scripts without the coverage options, and the model tests simulate no RTL, so `make coverage` gets no data from them.
- The own-map witness run of a narrowing diagnosis waits for issue in `rcv_state` 1 and then goes to 4, where doc/rcv.rst gives state 2 while it waits (seen in top_rand_column_paths). The difference has not been resolved in the design or the specification.
- top_rand_large_sizes reaches `W` above 256 only with an average pooling job that the reduced build refuses with FOOTPRINT.
- Gate-level runs (`make gls-<unit>`): the SECDED and FIFO unit testbenches pass on their reduced netlists from X, and both run in `make test`. The dma, spm, chk, rcv, cmd, acc and saf netlists pass only the generated reset check (no control output X after reset), because Icarus 13 cannot compile their unit testbenches (concurrent assertions, unpacked structs, `automatic` variables in static blocks, unpacked array parameters), so `make gls` fails on them as not run. The spm, acc and saf testbenches also read signals inside the design, which a flat netlist lacks. The top-level smoke and repair tests have not run on a netlist, because the top-level testbench needs DPI-C, classes and virtual interfaces.
- The FIFO unit testbench compares `count`, `out_valid` and `in_ready` with `!=`, so an X on them passes in the RTL run; the gate-level run adds its own X check on those outputs.
- `make eqy-vpu_split`, the equivalence check of the split mld_vpu against its single-file shell, has not finished: 9,608 of 9,795 partitions are proven, every one that holds moved logic among them, and 187 inside the unchanged mld_vpu_wr (`rot_data`, `rot_valid`, `narrow_bytes`, `narrow_lanes`) stayed undecided after about 4 minutes each. The check flattens every unchanged submodule as well, so it runs for more than an hour at two jobs. The mld_vpu shell is 835 lines of declarations and the wiring of 15 instances, and its synthesis figure in doc/implementation.rst is from before the split.
- `proof-dma_release` is a bounded run of 24 cycles on mld_dma (abc bmc3), not a proof. The 24 cycles hold two store bursts of one beat each (the second ends in step 19), not two bursts of 16 beats. `proof-dma_ids` (no write ID is reused before its response) and `proof-dma_slots` (no store slot retires while a burst of it is staged or waits for its B response) are proved by k-induction, but the step from a W beat to a pending write ID is not. The checker's open store count does not count the transfers that a stopped tag ends without a completion, so its overflow assertion holds only for bounded runs.
- `proof-chk_lane` is proved by k-induction for INT tiles of one to 256 data rows on mld_chk_lane alone, and `proof-chk_row` is proved at DCOLS 3 only. The role map, weight sum selection and lane gathering of mld_chk, and every FP check, are in no proof.
- `proof-checksum` covers mld_pea only (ROWS 1, DCOLS 3). `proof-cse_rows` proves only the INT8 digit, magnitude and ones rows of mld_cse (ROWS 2, DCOLS 4), with the weight and window paths idle. The FP check rows and weight sums of mld_cse, and the checksum rows of mld_feed, are in no proof.
- top_fmap_n256 takes about two minutes of simulation at the reduced size.
- The full-size top-level tests run in `make test-full`, outside `make test`, because they need the full-size build (about five minutes) and run for ten to twenty minutes with `TEST_JOBS=2` or 3. `make test-full` ran as a whole on the design as it lands, and all 24 tests passed, each on its one fixed seed. The full-size array testbench (`make test-pea_full`) is also outside `make test`.
