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

## Known issues
