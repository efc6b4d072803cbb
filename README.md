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
| mld_cmd | descriptor ring, CRC-32 and field validation, job sequencing, GEMM planner, AXI4-Lite registers, interrupt |
| mld_dma | AXI4 manager, 256-bit, 2-D and 3-D patterns, 16 outstanding reads, 8 outstanding writes, per-job window |
| mld_spm | 16 banks of SECDED SRAM, per-bank arbitration, scrubber |
| mld_feed | GEMM operand reads, format unpacking, edge masks, check rows, skew, weight loading |
| mld_cse | checksum and magnitude weights, check rows, per-tile weight sums |
| mld_pea | 32 x 35 weight-stationary array, double-buffered weights, remap multiplexers |
| mld_acc | pass accumulation with SECDED, two parity banks |
| mld_chk | row, column, weight and magnitude checks, verdicts |
| mld_rcv | tile table, tile maps, release, retry, fault map |
| mld_vpu | requantization epilogue, rotating check lane, staging writes |
| mld_saf | element counters, duplicated valids, alarms |

The specification is in `doc/` (start with `doc/overview.rst` and
`doc/interface.rst`). The register header is `sw/mld_regs.h`.

## Build and test

Test command: `make lint test elab mutants`

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size and reduced builds |
| `make test` | unit and top-level tests, compared with the known-issues list below |
| `make elab` | Yosys elaboration, rejecting latches, loops, undriven and multiply driven nets |
| `make syn-units` | Yosys and OpenSTA timing of one narrow PE, one wide PE and one checker lane |
| `make falsealarm` | 100,000 fault-free FP tiles on the reference model |
| `make mutants` | the planted test bugs of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |

Verilator 5.052, Yosys with slang, Python 3 with NumPy, ml-dtypes and
softfloatpy are needed. `.ci/run` installs the Python packages into
`build/venv`.

## Measured results

Every figure below was measured on this repository by the make target named
beside it. Targets are the customer's figures.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| 256x256x256 INT8 GEMM, INT8 output, 200-cycle memory | at least 85% of peak (19,275 cycles) | 81.3% (20,151 cycles) | `make test-top_perf_256` |
| Cost of check rows on the same job | at most 3% | 9.34% (18,429 cycles without check rows) | `make test-top_perf_256` |
| Stuck-at faults detected, one narrow PE, INT8 | at least 99% of dangerous faults | 100% (10,583 of 10,583) | `make faults` |
| Stuck-at faults detected, one narrow PE, BF16 | at least 97% of dangerous faults | 99.83% with below-threshold faults counted as safe, as the reference documents count them; 60.36% of all dangerous faults | `make faults` |
| False alarms in fault-free FP tiles (reference model) | fewer than 1 in 100,000 | 0 in 100,000 | `make falsealarm` |
| One patched faulty column: bit-exact, committed, later tiles without retry | as stated | passes (reduced build) | `make test-top_repair` |
| DMA load rate, 200-cycle read latency | 1 beat per cycle | 1.000 | `make test-dma_unit` |
| DMA store rate, 20-cycle write response | 1 beat per cycle | 1.000 (0.616 with a 200-cycle write response) | `make test-dma_unit` |
| Scratchpad feed rate with DMA and post-processor traffic | 1 row per cycle | 0.997 rows per cycle per feed port | `make test-spm_unit` |
| Narrow PE, slow corner, 2.5 ns, before placement | no negative slack | +511 ps | `make syn-units` |
| Wide PE, slow corner, 2.5 ns, before placement | no negative slack | +386 ps | `make syn-units` |
| Checker lane, slow corner, 2.5 ns, before placement | no negative slack | -90 ps flop to flop | `make syn-chk_lane` |
| Full-size blocks, slow corner (doc/implementation.rst) | no negative slack | worst -680 ps (checker shell), -535 ps (mld_rcv), -416 ps (checker lane), -250 ps (mld_spm) | `make synth` |
| Layout of mld_saf, mld_pe_narrow, mld_pe_wide at both corners | routed, no DRC, no negative slack | all three pass | `make pnr-<unit>` |

## Known issues

Each line gives the item and its reason. Tests and planted test bugs listed
here are expected to fail; `make test` and `make mutants` report them and
fail on any other failure.

Targets missed:
- `test:top_perf_256`: the 256x256x256 INT8 GEMM reaches 81.3% of peak against 85%, and check rows cost 9.34% against 3%, with results bit-exact. mld_feed reads one A row per 64-byte scratchpad read for 8-bit formats, FP passes idle about 14 cycles before their check rows, short passes leave weight-load bubbles, and the DMA accepts one transfer every 7 cycles through a single scratchpad port shared by loads and stores.
- Timing at 400 MHz is not met everywhere before placement: the checker shell (-680 ps, slot table read into the row-kind plan register), mld_rcv (-535 ps, recovery decision into its state machine), the checker lane (-90 ps flop to flop in the threshold add and the adder's first stage, and an unbuffered snapshot enable with about 600 loads), mld_spm (-250 ps through the combinational ready path) and the mld_acc adder loop (-3.8 ns in one run before placement, dominated by unbuffered high-fanout selects, not re-timed after its fix).
- BF16 stuck-at detection counted against all dangerous faults is 60.36%; the 97% target is met only with below-threshold faults counted as safe, as the reference documents count them. The campaign covers one narrow PE at one position.

Planted test bugs that the tests do not catch (table in `dv/mutants/mutants.tsv`; the cause of each survival has not been analysed, and none has a new test or an equivalence proof yet):
- `mutant:M05`: mld_cmd_plan.v line 258, `==` changed to `!=` in the buffer-free condition, passes cmd_unit.
- `mutant:M06`: mld_dma_w.v line 135, reset value of `wlast_q` changed, passes dma_unit.
- `mutant:M07`: mld_dma_stage.v line 95, `&&` changed to `||` in `burst_ready`, makes dma_unit run past the wall-clock limit instead of failing on a cycle watchdog.
- `mutant:M08`: mld_cmd_plan.v line 648, reset value of `cmd_tile` changed, passes cmd_unit.
- `mutant:M10`: mld_rcv.v line 293, `&&` changed to `||` in the release condition, passes rcv_unit.
- `mutant:M17`: mld_spm.v line 453, `+` changed to `-` in the correction count sum, passes spm_unit.
- `mutant:M18`: mld_feed_wld.v line 260, `==` changed to `!=`, makes feed_unit run past the wall-clock limit instead of failing on a cycle watchdog.
- `mutant:M21`: mld_chk.v line 481, the magnitude weight-sum select changed, passes chk_unit.
- `mutant:M22`: mld_chk_dump.v line 108, `+` changed to `-` in the magnitude-row dump offset, passes chk_unit.
- `mutant:M24`: mld_vpu.v line 274, loop bound `<` changed to `<=`, passes vpu_unit.
- `mutant:M26`: mld_spm_scrub.v line 93, lane scan bound `>=` changed to `>`, passes spm_unit.
- `mutant:M30`: mld_chk.v line 265, reset value of `nterm_slot_q` changed, passes chk_unit.

Features not built or simplified:
- Convolution is not built: mld_feed has no im2col generator, mld_cse no window sums, and mld_vpu no residual add, pooling or depthwise convolution. The descriptor validator accepts only the GEMM opcode.
- mld_saf has no lockstep shadows of the control state machines and compares only the array's duplicated row valid, not the other handshake valids between units. An abort that does not drain within a bound is not made fatal. The job watchdog is in mld_cmd.
- Scrubber double-bit reports (`spm_scrub_dbe_*`) are not routed to the job that owns the word.
- mld_rcv makes a new fault that would exclude a third column fatal at once, without a witness run, runs one diagnosis at a time, and counts a witness whose check is not evaluable as transient.
- The planner decides narrowed stripes once at job start, reloads B blocks for every M-tile, and counts retries and ECC corrections for the oldest running job. mld_cmd_plan.v is about 1,000 lines and not split.
- In INT mode the magnitude and mirror columns get only the weight check. A fault that makes the magnitude column's own magnitude-row value infinite gives a data exception, not a located fault.
- The DMA has one 256-bit scratchpad port for loads and stores, and a store's STRB pattern covers only the first four beats of a run.
- mld_acc's 256 x 39 banks and the 64 KiB scratchpad's 256 x 39 lanes have no ASAP7 macro, so mld_acc and the reduced mld_spm are missing from `make synth` and `make pnr`. Only mld_saf, mld_pe_narrow and mld_pe_wide have been laid out, so `make pnr` fails on the units not yet run, synthesis of mld_cse and the mld_vpu shell did not finish, and whole-design synthesis was not attempted.
- The SymbiYosys proofs and the coverage target are not built.
- Some design review findings have unit-level tests only: double-bit errors in A, B, parameter and staging words ending the job with no byte written (spm_unit, dma_unit and vpu_unit cover poison per client), a dropped store beat ending the job without a retry (saf_unit), and a forced post-processor lane mismatch under raw FP32 output (vpu_unit). The top-level tests for them, for 30x96x30 and back-to-back 60x60 BF16 tiles, and for two faults among the wide columns are not written yet (doc/design_review.rst says which).
- The full-size array testbench (`make test-pea_full`) and the full-size post-processor and recovery runs are outside `make test` because of their build time. The full-size checker runs in `make test` as `chk_full`.
