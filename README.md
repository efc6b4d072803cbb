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
for one 400 MHz clock in ASAP7. This is version 0.1.0, as the `VERSION`
register reads (doc/interface.rst).

```
 AXI4-Lite --> mld_cmd --(loads, stores, descriptors)--> mld_dma <==> AXI4 256-bit
                 | tiles                                    |
                 v                                          v
 mld_rcv --> mld_feed --rows--> mld_pea --> mld_acc --> mld_chk --verdict--> mld_rcv
               |  ^ check rows     ^ map        |  \--> mld_vpu --> mld_spm (staging)
               v  |                             |
             mld_cse                       mld_saf --> alarms
```

The interrupt `irq` comes from mld_cmd.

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

`.ci/run` runs exactly these five targets, one test or proof per core. On an 8-core machine beside one layout at two cores, the whole `.ci/run` took 34 minutes (2,027 s, the package install included) on commit `f8c4f71`, with every checker bound at the top level: lint and elab were clean, all 155 tests ended as expected, the planted test bugs ended 64 killed, 2 proven equivalent and 2 listed, and all 27 proofs passed. Every other target below (`test-full`, `coverage`, the random sweeps, `synth`, `synth-time-top`, `pnr`, the gate-level runs and `falsealarm`) takes longer and is run outside it.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size and reduced builds |
| `make test` | unit and top-level tests, compared with the known-issues list below |
| `make test-full` | the full-size top-level tests (about 14 minutes with `TEST_JOBS=2`, after two builds of about five minutes each, the second with the window stream force), compared with the same list |
| `make elab` | Yosys elaboration, rejecting latches, loops, undriven and multiply driven nets |
| `make syn-units` | Yosys and OpenSTA timing of one narrow PE and one wide PE |
| `make synth` | full-size synthesis and slow-corner timing, block by block (doc/implementation.rst) |
| `make synth-area` | the area table of the checking logic from the block results of `make synth` |
| `make synth-time-<unit>` | mld_vpu, mld_chk or mld_cse timed as a whole from the netlists of its blocks |
| `make synth-time-top` | mld_top timed whole at the slow corner from its eleven reduced unit netlists, so that the paths between units and the reset tree are timed, failing on negative slack (doc/implementation.rst) |
| `make falsealarm` | 100,000 fault-free FP tiles on the reference model |
| `make falsealarm-rtl` | at least 100,000 fault-free FP tiles through the reduced design, in parallel chunks |
| `make test-random-sweep FIRST=a LAST=b N=40` | a range of random seeds from one build, in parallel, with a pass or fail line per seed and a total |
| `make proofs` | the SymbiYosys proofs of doc/verification.rst, failing on any proof that does not pass |
| `make mutants` | the planted test bugs of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test, and the equivalence proofs of `dv/mutants/equivalent.tsv` for rows whose test passes; the run ends with the count of each result |
| `make test-random SEED=7 N=60` | one seed of the random top-level regression (doc/verification.rst) |
| `make coverage` | the tests of `make test` with Verilator line and branch coverage and the testbench's functional coverage, two at a time (`COV_JOBS`), the recovery, safety and directed coverage tests first, each with a time limit, compared with the known-issues list and reported per unit (doc/verification.rst). The full-size testbench of top_perf_256 takes functional coverage only |
| `make gls-<unit>` | a unit's reduced ASAP7 netlist under its own unit testbench in Verilator from random flop values, with each cell written as its liberty logic, and from X in Icarus for a reset check; `make gls-top` runs top_smoke_2x2 with every unit as its netlist (mld_pea by its columns; its build peaks at about 11 GB, so set `GLS_MEM_MB=18000`, as its default cap is 7,000 MB), and `make gls` runs them all and gives pass or fail per run (doc/implementation.rst) |

Verilator 5.052, Icarus Verilog, Yosys with slang, SymbiYosys with bitwuzla, eqy, and Python 3 with NumPy, ml-dtypes,
softfloatpy and kyupy are needed. `make synth` and `make pnr` also need OpenSTA and the OpenROAD flow with ASAP7. `.ci/run` installs the Python packages into
`build/venv`.

## Measured results

Every figure below was measured on this repository by the make target named
beside it. Targets are the customer's figures.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| 256x256x256 INT8 GEMM, INT8 output, 200-cycle memory | at least 85% of peak (19,275 cycles) | 89.6% (18,287 cycles, the slower of two runs, each from an idle engine), on commit `a2a4d34` | `make test-top_perf_256` |
| Cost of check rows on the same job | at most 3% | 0.93% (18,287 against 18,119 cycles on average, runs in the order on, off, off, on), on commit `a2a4d34` | `make test-top_perf_256` |
| 256x256x256 BF16 GEMM, BF16 output | reported only | 71.2% of peak (23,022 cycles), on commit `a2a4d34` | `make test-top_perf_256` |
| Stuck-at faults detected, one narrow PE, INT8 | at least 99% of dangerous faults | 100% (10,557 of 10,557), on commit `a2a4d34` | `make faults` |
| Stuck-at faults detected, one narrow PE, BF16 | at least 97% of dangerous faults | 99.85% with below-threshold faults counted as safe, as the reference documents count them; 62.85% of all dangerous faults, on commit `a2a4d34` | `make faults` |
| False alarms in fault-free FP tiles (reference model) | fewer than 1 in 100,000 | 0 in 100,000 (0 data exceptions), on commit `a2a4d34` | `make falsealarm` |
| Random regression, fresh seeds at the reduced size, 40 jobs each | every seed passes | 20 of 20 (seeds 7000 to 7019) on commit `352dc38`, with every bound checker in the build, three at a time beside other runs (the sweep of seeds 7000 to 7023 was stopped for time after 20 seeds had ended, all passing), and 80 of 80 (seeds 6900 to 6979) on commit `1e1f4bf`, before the store beat queue of mld_saf and the pixel-run count of the planner were mended, in 1,667 s at three seeds at a time, and 100 of 100 (seeds 6800 to 6899) on `0e1483e`, with the same RTL. Seeds 6600 to 6799 passed 200 of 200 on `0eebdea76745`, before the depthwise check was rebuilt. Earlier designs in doc/verification.rst | `make test-random-sweep FIRST=7000 LAST=7023 N=40 PAR=3`, `make test-random-sweep FIRST=6900 LAST=6979 N=40 PAR=3` |
| Random regression, the 30 seeds that were run first, 40 jobs each | every seed passes | 30 of 30 (seeds 1000 to 1029) on commit `352dc38`, with every bound checker in the build, in 1,764 s at three seeds at a time beside other runs, and 30 of 30 on `98c4bee` before the mends | `make test-random-sweep FIRST=1000 LAST=1029 N=40 PAR=3` |
| Random regression, fresh seeds at the full size, 20 jobs each | every seed passes | 3 of 3 (seeds 1775 to 1777) on commit `1e1f4bf` and 5 of 5 (seeds 1770 to 1774) on `0e1483e`, both before the store beat queue of mld_saf and the pixel-run count of the planner were mended. Seeds 1760 to 1769 passed 10 of 10 on `0eebdea76745`, before the depthwise check was rebuilt. Earlier designs in doc/verification.rst | `make test-random-sweep FIRST=1775 LAST=1777 N=20 SIZE=full PAR=2` |
| False alarms in fault-free FP tiles through the reduced design | fewer than 1 in 100,000 | 0 in 100,926 tiles (no retry, transient or repair, every job as the model), on commit `4e9e77a94f0d`, before later changes to the GEMM path (known issues) | `make falsealarm-rtl` |
| One patched faulty column: bit-exact, committed, later tiles without retry | as stated | passes at both sizes | `make test-top_repair`, `make test-top_repair_full` |
| Cost of a stuck column to the job at full size | at most one tile time plus 100 cycles per tile run again | 652 and 615 extra cycles against 781 for a fault from a middle or the last tile; 1,052 against 1,660 when the fault starts in the first tile and tiles 0 and 1 run again (commit `4e9e77a94f0d`, with the verdict 48 cycles after a tile's last row, and the same figures on `8dd71ae` in `make test-full`) | `make test-top_repair_cost_full` |
| Cost of a transient in the first tile of the 256x256x256 INT8 GEMM | at most one tile time plus 100 cycles | 2,080 extra cycles against 2,528, unlocated (four rows) and located (one element), on commit `4e9e77a94f0d` and again on `8dd71ae` in `make test-full` | `make test-top_transient_cost_full` |
| Same GEMM with raw INT32 output, as the first job after reset | reported beside INT8 | 19,519 cycles against 19,837 for INT8 output in the same test (M_t 128 and 256), on commit `8dd71ae` in `make test-full` | `make test-top_raw_perf_full` |
| DMA load rate, 200-cycle read latency | 1 beat per cycle | 1.000, on commit `a2a4d34` | `make test-dma_unit` |
| DMA store rate, 20-cycle write response | 1 beat per cycle | 1.000 (0.616 with a 200-cycle write response); a 256-row tile image leaves in 17 bursts, on commit `a2a4d34` | `make test-dma_unit` |
| Scratchpad feed rate with DMA and post-processor traffic | 1 row per cycle | 0.996 rows per cycle per feed port, on commit `a2a4d34` | `make test-spm_unit` |
| Narrow PE, slow corner, 2.5 ns, before placement | no negative slack | +465.0 ps, on commit `a2a4d34` | `make syn-units` |
| Wide PE, slow corner, 2.5 ns, before placement | no negative slack | +430.1 ps, on commit `a2a4d34` | `make syn-units` |
| Full-size blocks, slow corner, before placement (doc/implementation.rst) | no negative slack | 27 of 27 blocks synthesized, every timed block with positive slack. The 16 blocks of mld_cse, mld_chk, mld_vpu and mld_feed are on commit `0e1483e` with the rebuilt depthwise check, with worst slacks of +27.2 ps in the identity walk mld_vpu_wwalk (from an input at its 500 ps budget, +171.5 ps when mld_vpu is timed whole), +110.5 ps in the checker shell, +361.8 ps in the mld_vpu shell, +458.3 ps in the window check lane, +656.1 ps in the window sums and +702.8 ps in the mld_cse shell. mld_cmd gives +83.7 ps (60,732 cells) on `b179a4d`, with the pixel-run count of the planner mended, and mld_saf +341.4 ps (20,783 cells, 2,894.7 um2) on `f4ba7f0` with the store beat queue rebuilt. The other 9 are on `80c3c83a32f3`, whose RTL of those blocks is unchanged, with +40.1 and +41.2 ps in the wide array columns as the worst. mld_vpu_lanes, the input selects of the post-processor lanes, has no register and no path between its ports, so it is timed only within `make synth-time-vpu` | `make synth-<block>` |
| Units timed whole from their block netlists, slow corner, before placement | no negative slack | mld_vpu +171.5 ps, mld_chk +110.5 ps, mld_cse +175.1 ps, on `0e1483e`; mld_pea not joined (known issues) | `make synth-time-vpu`, `make synth-time-chk`, `make synth-time-cse` |
| Paths between units and reset tree, reduced top level, slow corner, before placement | no negative slack | +138.4 ps worst between units and in the design (mld_vpu through the scratchpad grant into mld_vpu), hold +20.3 ps with an ideal clock, reset recovery +2,284.4 ps and removal +25.3 ps over 50,515 reset pins from an ideal net, 1,468,840 instances, on commit `b8ab59e` | `make synth-time-top` |
| Line and branch coverage of every unit, and the functional bins | at least 90% each, every bin hit | lines 96.2% to 100%, branches 93.3% to 100%, 239 of 239 bins, on commit `c4c7943` with every bound checker in the top-level builds (81 minutes beside two layouts, 154 tests; top_stq_halt_rd_open came later) | `make coverage` |
| Reduced top level on the unit netlists, one top-level test | passes | top_smoke_2x2 (seed 11) passes with all eleven units as their netlists (1,352,782 cells, 196,855 flops) started from random flop values, on commit `4649723`, before the store beat queue of mld_saf and the pixel-run count of the planner were mended; Verilator build 992 s with a peak of 10.8 GB on a machine with nothing else running, simulation 17 s | `GLS_MEM_MB=18000 JOBS=8 make gls-top` |
| Layout of the units at both corners (doc/implementation.rst) | routed, no DRC, no negative slack | with the block settings (up to M5, power pins on M5): mld_spm_bank, mld_dma_r, mld_dma_stage, mld_cse_cstage, mld_cse_wcol, mld_cse_alane, mld_cmd_val (`f4ba7f0`), mld_chk_lane, mld_vpu_wmac, the rebuilt mld_vpu_wchk and mld_cmd_plan (`189fe04`) pass. Routed earlier up to M7: mld_pe_narrow, mld_pe_wide, mld_rcv, mld_pea_col, mld_vpu_lane and mld_saf before its shadows pass. mld_saf with its shadows, mld_dma_xchk, mld_cse_win and mld_feed_win miss after two attempts, mld_acc misses its first, and no shell is laid out (table below) | `make pnr-<unit>` |

The layout runs at the reduced size (8 rows by 11 columns, 64 KiB). A unit
is laid out whole when it fits the memory of the machine in detailed routing
(mld_acc, 54,607 cells after global routing, took 20 GB of the 23 GB), and otherwise by its repeated leaves or by blocks
placed in a shell. Cells are from `make gls-<unit>` at the reduced size, from
`make pnr-cells-<unit>` (mld_feed), or from `make synth` where a unit has not
been synthesized at the reduced size.

| Unit | Cells | Laid out | Result |
| --- | --- | --- | --- |
| mld_saf | 19,866 | whole | passed before its shadows were added. With them, the first attempt stopped for time at 4,451 violations after the first detailed-route pass and the second at 2,287 violations at 60% of that pass. With the rebuilt store beat queue (one more input, `m_axi_wlast`) a first run was stopped in placement, and the second (commit `f4ba7f0`, `MLD_CORES=3`, 28,806 cells after placement) passed global routing without overflow and left 5,672 violations after the first detailed-route pass and 3,112 at 60% of the second, its best figure, when the kernel stopped it for lack of memory at 15.7 GB after 2,915 s |
| mld_rcv | 12,361 | whole | passes on the third run (17,305 cells after layout, commit `cb28d5302afa`), with the 20 ps hold margin; the second attempt had failed hold at the fast corner by 6.1 ps |
| mld_pea | 11 columns of about 26,000 | by column (mld_pea_col, ROWS=8) and by PE | mld_pe_narrow and mld_pe_wide pass; mld_pea_col passes on its second attempt (31,207 cells after layout, commit `0d50f8ace339`); the shell was not run |
| mld_chk | 204,406 (reduced netlist synthesized for `make gls-top` on `1e1f4bf`; 476,232 before the tile-end work was shared) | by leaves (11 mld_chk_lane) and the shell (chk_shell) | mld_chk_lane passes again with the block settings (9,938 cells after layout, commit `1e1f4bf`); the shell netlist holds 137,349 cells of its own, more than twice what the machine routes, so the shell is not laid out |
| mld_vpu | 395,046 in the full-size shell alone | by leaves (9 mld_vpu_lane, 9 mld_vpu_wmac, 8 mld_vpu_wchk) and the shell (vpu_shell) | mld_vpu_wmac (9,607 cells after layout) and the rebuilt mld_vpu_wchk (4,593) pass with the block settings on `1e1f4bf`; mld_vpu_lane passes on its fourth run (26,598 cells, commit `0d50f8ace339`) routed up to M7 and has not been routed with the block settings; with the dump and result queues in RAM the shell netlist holds 166,266 cells with the identity walk inside (`0e1483e`), more than twice what the machine routes, so the shell is not laid out |
| mld_cse | 174,933 (reduced netlist synthesized for `make gls-top` on `1e1f4bf`) | by leaves (8 mld_cse_cstage, 10 mld_cse_wcol, 8 mld_cse_alane), the window sums as one block (cse_win) and the shell (cse_shell) | mld_cse_cstage (4,700 cells after layout, commit `80c3c83`), mld_cse_wcol (7,380) and mld_cse_alane (7,538, both on `1e1f4bf`) pass with the block settings; the window sum block misses after two attempts: the first was killed by the kernel for lack of memory at 50% of its first detailed-route pass (1,658 violations at 7.6 GB), and the second stopped for time at 80% of its second detailed-route pass with 2,845 violations, its best figure (8,513 after the first pass, 9.1 GB); so the shell cannot be laid out |
| mld_spm | 63,202 | by its 16 banks (mld_spm_bank, 8 macros each) as blocks, and the shell | mld_spm_bank passes again with the block settings, routed up to M5 with its power pins on M5 (3,194 cells, commit `80c3c83`), after a macro grid was added to the block power grid; the shell misses after two attempts: the first placed its pins and its first global placement and was not finished, and the second finished its placement (about 65 minutes of global placement), its best figure, and was then run again from its floorplan because the configuration file had a newer time stamp, and stopped for time in that placement |
| mld_dma | 56,717 with its store staging banks (85,838 before) | by the transfer check, the store staging and the read channel as blocks, and the shell | mld_dma_r and mld_dma_stage pass again with the block settings (14,417 and 14,197 cells, commit `80c3c83`); mld_dma_xchk misses after two attempts (best figure 1,813 violations in its second detailed-route pass), so the shell cannot be laid out; the shell netlist (21,448 cells) is built against black boxes of the blocks |
| mld_cmd | 60,131 | by the planner and the descriptor check as blocks, and the shell | mld_cmd_val passes with the block settings (22,764 cells after layout, setup +519.5 ps at WC and +1,306.4 ps at BC, hold +37.5 and +12.6 ps, no DRC, 2,712 s at 2 cores, commit `f4ba7f0`, the same figures as on `1e1f4bf`); mld_cmd_plan passes on its second attempt with the block settings and the mended pixel-run count (39,198 cells after layout, setup +68.6 ps at WC and +1,078.7 ps at BC, hold +41.1 and +8.6 ps, no DRC, 7,944 s at 4 cores, commit `189fe04`), after the first stopped for time with 2,927 violations; the shell has not run; the shell netlist (22,737 cells) is built against black boxes of the blocks |
| mld_acc | 49,366 | whole | misses its first attempt (commit `f4ba7f0`, 2 cores): global routing of its 54,607 cells ended with no overflow and +1.7 ps of setup slack at WC, and detailed routing peaked at 20.0 GB, left 17,875 violations after its first pass and was stopped to free the memory for the regression at 30% of the second pass (13,717 violations), 97 minutes after the start; a second attempt needs most of the machine's memory |
| mld_feed | 74,242 and 36 macros (reduced netlist synthesized for `make gls-top` on `1e1f4bf`) | by its three operand streams as blocks, and the shell | mld_feed_win misses after two attempts, both in global routing beside its queue macros: 558 overflows at 40% utilization and 4 at 30%, its best figure; the first attempt of mld_feed_row (30%) ended the same way with 92 overflows; mld_feed_wld has not been run; the next attempts derate the routing layers less (`syn/pnr/unit_feed_*.mk`); the shell cannot be laid out while mld_feed_win misses |

## Area of the checking logic

The engine checks its array instead of running a lockstep copy of it, so
the table sets the 32 data columns of the array beside the logic that
checks them. Each area is a sum of full-size blocks (32 rows, 32 data
columns, 35 physical columns, 512 KiB), each synthesized with
`make synth-<block>` and multiplied by its count in the design: the blocks
of mld_cse, mld_chk and mld_vpu on commit `0e1483e`, the array columns and
mld_saf on `80c3c83a32f3`. `make synth-area` adds them up into
`build/synth/area.txt`. Per data column is the area divided by 32. The
blocks and the reasons for each assignment are in doc/implementation.rst
(Area of the checking logic).

| Part | Blocks | Area (um2) | Per data column (um2) | Before the depthwise check was rebuilt (um2) |
| --- | --- | ---: | ---: | ---: |
| Data columns | 31 narrow and 1 wide mld_pea_col | 459,189 | 14,350 | 459,189 |
| Checksum, magnitude and spare columns | 3 wide mld_pea_col | 55,511 | 1,735 | 55,511 |
| mld_cse without its window sums | shell, 32 chain stages, 34 weight sum columns, 32 check row lanes | 82,188 | 2,568 | 82,084 |
| Window sums of mld_cse | mld_cse_win with 16 fakeregfile_128x64 | 16,683 | 521 | 92,704 |
| mld_chk | shell with two tile-end walks, 35 lanes | 71,977 | 2,249 | 73,316 |
| Window checks of mld_vpu | 32 mld_vpu_wchk, the identity walk, mld_vpu_wpar | 17,097 | 534 | 84,178 |
| Rotating check lane of mld_vpu | lane, window MAC, compare, input selects | 5,928 | 185 | 5,979 |
| mld_saf | 1 | 2,692 | 84 | 2,692 |
| Checking logic | all parts but the data columns | 252,075 | 7,877 | 396,464 |

The checking logic is 0.55 times the area of the data columns, where it was
0.86 times. The depthwise identity check (window sums and window checks)
takes 33,779 um2, against 34,989 um2 for the 32 window MACs whose work it
checks, where it took 176,882 um2. The window sums keep their partial sums
in register file macros with one FP32 adder per lane, and the window checks
keep only the pixel-rate partial sums in each lane, with the row-end work in
one walk over the lanes (doc/feed.rst, doc/vpu.rst). The three largest parts
are now mld_cse without its window sums (2,568 um2 per data column, its
FP32 adders and four-sum accumulators in the weight sum columns, check row
lanes and chain stages), mld_chk (2,249 um2, the lanes and the shell with
its snapshot banks in flops) and the checksum, magnitude and spare columns
(1,735 um2, three wide array columns that the scheme needs). Cutting them
has not been attempted (doc/implementation.rst, Area of the checking logic).
Logic of other units that serves the checks is left out: the check row
generation and window stream parity of mld_feed, the accumulation of check
rows in mld_acc and the recovery in mld_rcv. Their share of those blocks has
not been measured.

## Known issues

Each line gives the item and its reason. Tests and planted test bugs listed
here are expected to fail; `make test`, `make test-full` and `make mutants`
report them and fail on any other failure.

Data corruption and targets missed:
- BF16 stuck-at detection counted against all dangerous faults is 62.85% (`make faults` on `a2a4d34`); the 97% target is met only with below-threshold faults counted as safe, as the reference documents count them. The campaign covers one narrow PE at one position.

Planted test bugs (table in `dv/mutants/mutants.tsv`):
- The table holds 68 rows. M22, M32, M34 and M36 left it because their lines are gone, M47 to M50 were drawn from the tile-end walk group, M51 to M64 were chosen by hand on the non-finite rule of the checker, M56 on three lines, M65 and M66 by hand on the depthwise identity walk, and M67 to M72 by hand on the store access of the window sums (doc/verification.rst). The whole `make mutants` run of a local `.ci/run` on commit `09e8119`, whose table and RTL the design as it lands keeps, ended with 64 killed, 2 proven equivalent (M24, M45) and M31 and M50 as the listed survivors. Six of M51 to M64 survived chk_unit until five cases were added to it.
- `mutant:M50`: the reset value of `mrows_q` in mld_chk_dump set to all ones. It changes only `chk_dump_data` while `chk_dump_valid` is low, between reset and the first dump. The specification defines the dump words only on the cycles of `chk_dump_valid` (doc/chk.rst, Checksum dump), so no test can require a value there, and it survives. It cannot be proven equivalent, because the port value differs.
- `mutant:M31`: the column loop bound of mld_feed_win.v changed from `<` to `<=`. feed_win passes with it, and its equivalence proof is undecided, so it is listed. Since the read data queue of mld_feed_win moved into mld_fifo_ram, the miter proof (dprove) ran past its 600 s limit on a quiet machine (619 s), eqy (k-induction of depth 2) fails its base case in 70 s on the loop variable `column`, which the change is bound to leave different (`python3 scripts/mutants_eqy.py --method eqy M31`), and eqy with `column`, `narrow` and `wide` left unmatched was stopped after 300 s without a result. The row was proven by the miter in 71 s before that change.
- A checker whose non-finite rule locates too much is caught at the top level only with a stuck bit. top_nonfinite_fault kills M51 (row magnitude condition removed) with its row magnitude case, M53 (`cse_wabs` condition removed) with its `cse_wabs` case, M56 (every non-finite value located) with all three cases that must end as data exceptions, and M55 (none located) with its located case. No other top-level test has been run against those rows. Without a fault the magnitudes of a tile bound its values, so only a rule that drops every magnitude condition (M56) can locate a fault-free non-finite value. top_nonfinite_data, written for that rule, was not run against any row. The `cse_wabs` case reaches the limit only at exactly 2^127, through the upward sum of mld_cse against the round-to-nearest sum of the array. The `scripts/mutants_run.py` builds of these runs were stopped by the out-of-memory killer, so the rows were built by hand in copies (doc/verification.rst).
- Rows M43 to M46 are the rows that the draw rules from before the second draw give on that draw's tree. Whether those rules were ever run for that draw is not recorded, so the four rows are a reconstruction.

Features not built or simplified:
- Depthwise convolution and pooling windows are limited to 3x3 (the specification's limit). FP depthwise convolution and FP average pooling take one tap every three cycles. A depthwise row with check rows waits for mld_cse to combine the window sums, which share one store read port and one adder per lane. With FP taps every third cycle, as mld_vpu takes them, the tail of a row from its last data beat to its last beat grows from 104 to 113 cycles for an FP 3x3 kernel (about 2% of a row of 16 pixels) and from 43 to 57 cycles for an INT8 3x3 kernel (about 7% of a row of 16 pixels). With the ports at full rate the window sum pixels wait 14 (1x1) to 38 (3x3) cycles for INT8 and 20 to 68 cycles for FP, where the flop design waited 14 to 24 cycles (`test-feed_win`, doc/feed.rst). FP data beats of a tile with check rows are taken at most every second cycle. The depthwise weight store (18,432 flops at full size) stays in flops, because it takes three accesses per cycle and single-port macros of the same function are larger (doc/implementation.rst).
- Scratchpad ECC corrections, scrubber reads included, are counted for the job whose tag owns the scratchpad half, so a correction of a word outside a running job's buffers still counts in that job's record. The model does not predict corrections, so top_count_jobs checks the scratchpad case only as at least one in the job with the flipped word and none in the other.
- The window stream parity misses an even number of flipped bits in one lane operand.
- The depthwise weight check misses a stuck weight bit whose changes cancel in the lane's sum of taps. In `test-vpu_unit` one of the four stuck weight tiles is such a case (two taps moved by +2^-6 and -2^-6), and only the check lane catches it, on the pixels it repeats for that lane.
- A checked depthwise row whose data taps take fewer than `DCOLS + 8` cycles (40 at the full size) waits the difference before its check pixels, because the lanes keep only one row's check results for the shared identity walk (doc/vpu.rst, Depthwise checks). At the full size a 1x1 INT8 row waits 39 - `OW` cycles when its window sums are ready at once, and still waits behind the present 14-cycle wait of mld_cse when it is 16 pixels wide or less (next line). On whole layers (`make test-top_dw_cost_full`) the check rows now cost 15 to 21 cycles per output row for INT8 1x1, 60 to 61 for INT8 3x3, 26 to 29 for BF16 1x1 and 114 to 116 for BF16 3x3, against 10 to 16, 40 to 41, 16 to 19 and 99 to 100 before the rebuild, while the cycles without check rows are unchanged (doc/verification.rst, Cost on the rebuilt check). An INT8 3x3 layer of width 30 takes 13.4% more cycles with check rows than without, where it took 9.0% more before.
- At the full size a checked 1x1 INT8 row of 16 pixels or fewer still waits for the identity walk behind the 14-cycle wait of mld_cse. Its first check tap would come `OW + 15` cycles after the last tap of the row before (measured at the reduced size), against the bound of 40, so rows of 1, 4, 8 and 16 pixels wait about 24, 21, 17 and 9 cycles, and rows of 24 and 30 pixels do not wait (`make test-top_dw_review_walk_wait_full`, doc/design_review.rst).
- The checker shadow does not compare the column roles, error bound or term count of a slot, and the post-processor shadow does not compare the output format, clip bounds, flags or failing lane of a slot.
- top_residual_fault runs at the reduced size only, and `make coverage` runs the window fault tests on the reduced force build only. The other window fault tests also run at the full size in `make test-full`, from a separate build with the window stream force (doc/verification.rst). top_pool_lane_fault forces lane 5 of an eight-channel job at both sizes, so the window stream parity of a pooling job is never tested on the last lane of a full tile.
- The design review of the rebuilt depthwise check (doc/design_review.rst, Rebuilt depthwise check) ran its two fault cases (top_dw_review_pair_rows and top_dw_review_dexc_same_lane) at the reduced size only, as they are registered only there, and it read the documents only, so its budgets rest on the bound assertions of mld_vpu for the `DCOLS + 8` rule, which has no spare cycle.
- The window sums have no unbounded proof. `make proof-cse_win_int` and `make proof-cse_win_fp` check every sum that the stream reads at DCOLS 1 against the wrapper's own sums, but only as bounded runs (24 cycles for INT8, which reach rows of one tap and up to five pixels and rows of two taps and one pixel, and 27 cycles for FP, which reach only rows of one tap and one or two pixels), and the FP run checks the order and rounding mode of the adds with a stand-in for the FP32 adder, not its arithmetic. A k-induction did not close (doc/verification.rst). `make equiv-cse` was removed, because its script refuses to run since the window sums moved into the register file. The mld_cse shell now places mld_cse_win as one block (`syn/pnr/units.txt`, `cse_win`), which has not been laid out.
- The duplicates of the combinational scratchpad request valids and of `feed_cse_win_valid` are second copies of their requesters' valid terms; no netlist check shows that synthesis keeps them apart from the primaries.
- The drain count of an aborted tag (codes 0x04 to 0x07) ends when a new job of the same tag starts its load, so a tile still held at that point is not reported. A stalled drain is reported at a fixed bound from the abort, 167,936 cycles in the reduced build (368,640 at the full size), which is long against a job because it covers the largest legal job's tag hold twice.
- A status valid and its duplicate stuck together outside a status step write nothing and raise no alarm, but hold back the running job's stores, so that job ends only by its watchdog.
- `make pnr-saf` on mld_saf with its shadows has no routed figures. Its first attempt (commit `323c62ef36d1`) stopped for time after the first detailed-route pass with 4,451 violations. On the design as it lands mld_saf has 5,411 pins, which do not fit the die of 20% utilization (5,268 pin slots), so the second attempt (commit `ba8c2c42cbb3`) ran at 12% with padded cells. It passed clock tree synthesis and global routing (clock slack +471.4 ps) and stopped for time at 60% of the first detailed-route pass with 2,287 violations and 11.6 GB of memory (doc/implementation.rst). With the rebuilt store beat queue, its next attempt (commit `f4ba7f0`) was stopped by the kernel for lack of memory at 60% of the second detailed-route pass with 3,112 violations, at a peak of 15.7 GB beside another layout. The layouts of mld_saf before its shadows, mld_pe_narrow and mld_pe_wide predate the register-pin port delays.
- top_count_jobs, like the random test and the repair tests, checks a job's retry count only as a range from the model's count to that count plus 4 (the slot count), because the model runs one job at a time and cannot see which tiles run again after a column commit that overlaps their run.
- A passing run is not held while a third-column witness run on one of its columns is out, because doc/rcv.rst holds a run only behind an undecided failure, and a third column is decided when its witness run starts. A FATAL job can therefore store a tile that passed with a stuck bit's error below the FP check bound (random seed 3136, replayed by top_rand_third_column_beside). The write check of a FATAL job accepts, byte by byte, the old value, the result, the fault-free result and the result of the tiles that pass with the fault, not tile by tile. That last value comes from a model run that skips fatal tiles, which covers array jobs with one stuck bit only.
- A passing run is held while a located failure on one of its columns is undecided, and that hold assumes that the tile ends of mld_vpu never wait for a release. Only the top-level tests back that assumption, and a held run can wait hundreds of cycles while the failure waits for a free slot.
- A witness run that passed but used a column of another undecided failure ends its diagnosis and is then decided again as a passing run. Its mirror evidence would be counted twice, but a witness run never has a mirror spare because its map excludes the columns under diagnosis, so no test has such a case.
- mld_rcv runs one diagnosis at a time: a tile that locates other new columns while a witness retry is in flight waits for its decision until that diagnosis ends. The early decision of a failed run at its verdict is exercised only twice in `test-rcv_unit`, and never for a failed own-map witness run.
- The planner decides the stripe width once at job start, so in a job where the second column is committed each later full-width tile takes a narrowed run and a tail run of up to four columns. It loads B once per job only when every B block of a GEMM or convolution job has its own buffer (depthwise weights are reloaded for every M-tile).
- The magnitude weight check row keeps the errors of one stuck weight bit from cancelling over the passes of a tile, but two faulty weights in one column whose errors have opposite signs can still cancel on both weight check rows, across passes as within one.
- The weight magnitude sum condition of the non-finite rule (doc/numerics.rst, Exceptions) was added to the model together with the checker change. Only `make test-chk_unit` and `make test-chk_full` have a case for it, against the testbench's own reference, so no test compares the model's form of that condition with the design.
- The port budgets of `syn/pnr/constraint.sdc` (500 ps in and out of every unit) do not add up across a unit boundary, so the paths between units are timed only by `make synth-time-top`, which times mld_top whole from its eleven reduced unit netlists at the slow corner before placement (doc/implementation.rst, Joined top-level timing). It passes on commit `b8ab59e`, and its tightest path (+138.4 ps) runs from the residual read request of mld_vpu through the scratchpad grant of mld_spm into the dump line queue of mld_vpu. The figures are from unplaced netlists with an ideal clock and an ideal reset net, at the reduced size, so logic that grows with ROWS and DCOLS is timed at a quarter of its width, and the pairs with less than 1,000 ps (doc/implementation.rst) must be timed again after layout. mld_vpu is synthesized there with its lanes, window MACs and window checks as netlists of their own, because flat it was still in its first ABC pass when it was stopped after 40 minutes. `make gls-top` still synthesizes mld_vpu flat. The timer needs about 5.6 GB, and beside a layout the run can stop after 20 minutes of pause for memory.
- mld_pea cannot be timed as a whole from its full-size block netlists like mld_vpu, mld_chk and mld_cse (`make synth-time-<unit>`), because its narrow and wide columns are blocks of one module that the netlists cannot tell apart. At the reduced size `make synth-time-top` binds each column instance to the netlist of its parameter set.
- The checking logic takes 0.55 times the area of the 32 data columns it checks (252,075 against 459,189 um2, `make synth-area`), so against a second copy of the data columns it saves about 45% of their area before that copy's compare logic. mld_cse, mld_chk and the checksum, magnitude and spare columns take 83% of it, and no cut of them has been tried.
- The checker's two snapshot banks are enough only if every other checked tile end is at least ROWS+5 cycles from the one before it (37 at the full size, 13 at the reduced size), which follows from the pass rules of doc/pea.rst but is not proven. The bound assertion `walk_not_cut` checks it in `test-chk_unit`, `test-chk_full` and, with every other bound checker (`dv/top/mld_top_binds.f`), in every top-level test and random seed.
- In INT mode the magnitude and mirror columns get only the weight check. A fault that makes the magnitude column's own magnitude-row value infinite gives a data exception, not a located fault.
- The DMA has one 256-bit scratchpad port, so loads and stores that run together share one beat per cycle (doc/dma.rst).
- A job rung within about 2,048 cycles of reset waits for the scratchpad clear, so its first row comes about 1,550 cycles later than from an idle engine.
- `make pnr` fails, because not every unit passes. With the block settings (routed up to M5, power pins on M5), mld_spm_bank, mld_dma_r, mld_dma_stage and mld_cse_cstage pass on commit `80c3c83`, mld_cse_wcol, mld_cse_alane, mld_chk_lane, mld_vpu_wmac and mld_vpu_wchk on `1e1f4bf`, and mld_cmd_val on `f4ba7f0`. Routed up to M7, mld_saf (before its shadows), mld_pe_narrow, mld_pe_wide, mld_rcv, mld_pea_col and mld_vpu_lane pass; of these only mld_vpu_lane is a block of a shell, and it has not been routed with the block settings. The block power grid joins the M4 power pins of the fakeram macros to its M5 stripes (`syn/pnr/block_pdn.tcl`). The template repairs hold with 20 ps to spare. Misses after two attempts, each with its best figure: mld_dma_xchk (1,813 violations in its second detailed-route pass), spm_shell (placement finished), mld_cse_win (the first attempt killed by the kernel for lack of memory at 1,658 violations, the second stopped for time at 2,845 violations in its second detailed-route pass) and mld_feed_win (4 global-route overflows at 30% utilization). A block routed only up to M5 has just M5 over its macros, which block M1 to M4, and global routing overflowed there in mld_feed_win and mld_feed_row. mld_cmd_plan passes on `189fe04` (layout table). mld_feed_row (92 overflows) and mld_acc (13,717 violations in its second detailed-route pass, layout table) have had one attempt each, and mld_feed_wld none. No shell has been laid out: dma_shell, cse_shell and feed_shell cannot run while a block of theirs misses, cmd_shell needs the abstracts of mld_cmd_plan and mld_cmd_val from one machine and has not run, and the shells of mld_chk (137,349 cells of their own at the reduced size) and mld_vpu (166,266) are more than twice what the machine routes. A shell is synthesized against black boxes of its blocks and handed to the flow as a netlist (`MLD_LAST_STAGE=netlist make pnr-<shell>`). Note that a layout resumed after `syn/pnr/config.mk` has a newer time stamp than its results runs every stage again, because the flow takes the configuration as a prerequisite.
- `make coverage` meets 90% per unit, but two files stay below it: `rtl/saf/mld_saf_drain.v` (76.9% of lines, because no test holds a tile in a unit while the planner reaches its drain bound, or a tile in mld_feed at the unit bound) and the checker `rtl/acc/mld_acc_bind.sv` (85.7%, one line), on commit `c4c7943` (doc/verification.rst, Coverage results).
- fault_smoke simulates a Yosys netlist of one PE in kyupy, and the model and gate-level tests simulate no RTL, so `make coverage` gets no line or branch data from them. The full-size top-level testbench is built without line coverage in `make coverage`, because with it the model is about 300 MB of C++, so top_perf_256 gives functional data only. The hazard runs of pea_unit end at a failed assertion, where Verilator writes no coverage data, so pea_unit gives the data of its two legal runs only.
- top_rand_large_sizes reaches `W` above 256 only with an average pooling job that the reduced build refuses with FOOTPRINT.
- Gate-level runs (`make gls-<unit>`, `make gls-top`): the Verilator builds read each cell as its liberty logic. On `f4ba7f0`, with the rebuilt store beat queue of mld_saf and the mended pixel-run count of the planner, the saf, cmd, rcv and chk unit testbenches pass on their netlists, each with its reset check in the same run, and `make gate-level` passes on the full-size mld_saf netlist. The cmd unit testbench has no input row of 64 KiB, so its netlist run does not reach the mended pixel-run count. The dma testbench passes on `0d50f8a`, and the RTL of mld_dma is unchanged since. common_secded, common_fifo, acc and spm, whose RTL is also unchanged, passed on earlier commits against cell models and were not run again, except the regression runs of common_secded and common_fifo, which pass on `6973a22`. On `1e1f4bf`, `make gls-feed` passes all ten case sets of feed_unit on the mld_feed and mld_cse netlists (249,175 cells, 37,361 flops, Verilator build 206 s and 1,868 MB) with both reset checks, `make gls-cse_fadd` passes in Verilator, in Icarus and out of reset, and `make gls-pea_pe` passes on both PE netlists. mld_cse has no testbench of its own and runs only inside gls-feed and gls-cse_fadd. The window stream testbench (feed_win) has no gate-level run, because it reads signals inside mld_feed and mld_cse and forces one inside mld_feed. `make gls-pea` passes the legal program of pea_unit on the shell and its eleven columns (322,394 cells instanced), but its two hazard programs are left out with the bound checker they test, and its reset check watches no control output, because the columns have none and the shell is left out with its column black boxes. Its first run failed 209 of 4,180 result words, because Yosys had cut the candidate pin of the wide columns to the narrow width in the shell. That was a fault of the netlist flow, which now keeps the widths and stops on a resized port, and a top-level mld_pea netlist built before `6973a22` has it too. `make gls-vpu` synthesizes mld_vpu and the shadow beside it (424,473 cells, 59,553 flops, 1,867 s) and passes the reset check, but its testbench is not built, because it reads signals inside mld_vpu and forces its check result and window MAC inputs for the fault cases, so the run fails. `make gls-top` passes top_smoke_2x2 (seed 11) on the reduced top level with all eleven units as their netlists (Measured results). It makes no reset check from X, which the unit runs make, and the mld_pea shell has none in any run. `make gls` fails on every run without a result or without its reset check. The bound RTL checkers of spm and dma (`mld_spm_chk`, `mld_dma_chk.sv`) and the forced faults of `mld_top_saf_force.sv` and `mld_top_cases_force.sv` name signals inside the RTL and are left out of the netlist runs. The PDK Verilog cell models let a value pass two flops on one clock edge in Verilator 5.052, so the Verilator runs use the liberty functions instead.
- The FIFO unit testbench compares `count`, `out_valid` and `in_ready` with `!=`, so an X on them passes in the RTL run; the gate-level run in Icarus adds its own X check on those outputs, which Verilator, having two states, cannot make.
- `make eqy-vpu_split`, the equivalence check of the split mld_vpu against its single-file shell, has not finished: 9,608 of 9,795 partitions are proven, every one that holds moved logic among them, and 187 inside the unchanged mld_vpu_wr (`rot_data`, `rot_valid`, `narrow_bytes`, `narrow_lanes`) stayed undecided after about 4 minutes each. The check flattens every unchanged submodule as well, so it runs for more than an hour at two jobs. The mld_vpu shell is now 879 lines of declarations and the wiring of 16 instances, and the check was last run before the identity walk was added, so it must be run again.
- `proof-dma_release` is a bounded run of 24 cycles on mld_dma (abc bmc3), not a proof. The 24 cycles hold two store bursts of one beat each (the second ends in step 19), not two bursts of 16 beats. `proof-dma_ids` (no write ID is reused before its response) and `proof-dma_slots` (no store slot retires while a burst of it is staged or waits for its B response) are proved by k-induction, but the step from a W beat to a pending write ID is not. The checker's open store count does not count the transfers that a stopped tag ends without a completion, so its overflow assertion holds only for bounded runs.
- top_rand_staging_lag_pool, the directed case of the W channel fault that random seeds 6416 and 6437 found, reproduces that fault only with its registered simulation seed (1). With seeds 2 and 3, and in a replay of jobs 13 to 15 of seed 6416, the beats left the staging banks in time on the old RTL, so the case depends on memory timing and can stop covering the fault when that timing changes.
- No proof covers the staging bank rules of doc/dma.rst. The DMA checker asserts them in `test-dma_unit` and in every top-level test. The staging banks use 16 of the 64 words of each fakeram7_64x28, and the output register that `mld_ram_sp` keeps behind each macro adds 580 flops to mld_dma.
- `proof-chk_lane` is proved by k-induction for INT tiles of one to 256 data rows on mld_chk_lane alone, and `proof-chk_row` is proved at DCOLS 3 only. The role map, weight sum selection and lane gathering of mld_chk, and every FP check, are in no proof.
- `proof-checksum` covers mld_pea only (ROWS 1, DCOLS 3). `proof-cse_rows` proves only the INT8 digit, magnitude and ones rows of mld_cse (ROWS 2, DCOLS 4), with the weight and window paths idle. The FP check rows and weight sums of mld_cse, and the checksum rows of mld_feed, are in no proof.
- `make falsealarm-rtl` (0 in 100,926 tiles) was run on commit `4e9e77a94f0d`, and the GEMM path of the RTL has changed since (the read data queues of mld_feed, the registered tap index of mld_cse, the dump column words of mld_chk). It has not been run again.
- `make synth` has never run as a whole on one commit. Its 27 blocks were run one at a time with `make synth-<block>` on two commits whose RTL of each block is that of the design as it lands.
- The shared tile-end walk of mld_chk, the own-map witness runs and the release hold of mld_rcv, the store staging banks of mld_dma and the store beat queue of mld_saf were reviewed from the documents alone (doc/design_review.rst, Checker walk, recovery and store paths), and no test was run against its open rows. Fourteen of its 23 rows stay open. doc/rcv.rst gives no rule for an abort of the job whose tile holds a diagnosis (row 8), and its recovery cost cannot be met by a repair that narrows the map (row 12). A hidden WLAST beat puts the store beat count of every later burst one place behind (row 20), a poisoned staging read also raises cause 0x10 (row 19), and an own-map witness run with a data exception commits a suspect whose own checks passed (row 7). The other open rows ask for a rule in the unit's page. The identity walk of mld_vpu is reviewed in the section on the rebuilt depthwise check.
- The full-size top-level tests run in `make test-full`, outside `make test`, because they need the two full-size builds (about five minutes each) and run for ten to twenty minutes with `TEST_JOBS=2` or 3. `make test-full TEST_JOBS=6 TOP_JOBS=4` ran as a whole on commit `94bd3ff`, with every checker bound, and all 47 tests ended as expected, each on its one fixed seed, in 936 s with both full-size builds on an otherwise quiet 8-core machine. The full-size array testbench (`make test-pea_full`) is also outside `make test`.
- doc/ gives no bound on the cost of check rows for a depthwise output row (doc/feed.rst gives only the measured wait for the window sums), so `top_dw_cost` prints its figures and asserts only the results, and a slower row check cannot fail it (doc/verification.rst, Depthwise row-end checks).
- The mode 2 window stream force of mld_top_tb releases its bit one step after the clock edge that takes the flipped beat, and in Verilator 5.052 a flop written on an edge while one of its bits is forced keeps that bit's older value after the release. A beat loaded on that edge therefore keeps the flipped beat's original bit 20, so `top_residual_fault` can see a second corrupted transfer. `top_dw_walk_lane_flip` and `top_dw_walk_short_pair` use a job's last beat only, where no beat follows.
- That holding bits 20 and 21 of a lane at one passes the window stream parity in `top_dw_walk_lane_pair`, `top_dw_walk_short_pair` and `top_dw_walk_dexc_stuck` follows from the operand formats of doc/units.rst. The testbench cannot see which check failed the tile, so the tests show only that the tile fails with the right lane.
- The store beat count of mld_saf (doc/saf.rst, Store beat count) gives each write burst to the oldest open store when mld_dma issues it, and reads the issue, the burst length and the stopped tags from the shadow taps of mld_dma, so a change of the field order of those taps must be followed in `mld_saf.v`. A store that mld_dma refuses (ALIGN or XF_WINDOW) stays open until mld_cmd aborts its tag, and a burst of the other tag issued in between would be given to it. A status write must reach the port after its announcement, and no test makes it come earlier.
- The window check of the cmd unit testbench compares only the first run of a transfer with the window limit, and its ring has no input row of 64 KiB or more, so the wrong pixel-run count of such rows passed `test-cmd_unit`. The full-size top_row64k tests catch it, and top_tight_windows closes the window of every kind of job around its regions, because a window over the whole memory let the wrong count pass with 1,024 read bursts in place of 129.
- The array checker (`rtl/pea/mld_pea_chk.sv`) numbers the passes from the row kind in each row's tag and takes the buffer of a row from lane 0 of column 0, so a check row marked as data, or a row whose lanes disagree on the buffer, is not reported by it.
- In the tests that force a fault through `dv/top/mld_top_saf_force.sv` (top_saf_force and others), the bound rules that a forced case breaks on purpose are switched off from the case until the reset that ends it, and when a W beat is hidden from the port (top_stcount and some random seeds) the WLAST rule of the DMA checker is off until the next WLAST. Each rule is listed with its case in that file, and runs in every other test and case.
