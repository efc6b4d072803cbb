Physical implementation
=======================

The design is implemented in ASAP7 at 400 MHz (2500 ps) with the RVT cells.
Two flows run outside the regression. ``make synth`` synthesizes the full-size
build (ROWS=32, DCOLS=32, SPM_KIB=512, AW=40) block by block with Yosys and
times every block with OpenSTA at the slow corner. ``make pnr`` takes each
unit of the reduced build (ROWS=8, DCOLS=8, SPM_KIB=64) through the OpenROAD
flow and reports it at the slow (WC) and fast (BC) corners. Both flows read
the RTL from a commit (``HEAD`` unless you set ``MLD_REV``), so edits in your
work tree cannot reach a running job.

Constraints
-----------

Every block and unit is constrained by ``syn/pnr/constraint.sdc``.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 2500 ps, 50 ps setup and 20 ps hold uncertainty
   * - Input delay, every port except ``clk``
     - 500 ps maximum, 50 ps minimum, from the clock at a register clock pin of the block
   * - Output delay, every port
     - 500 ps maximum, -50 ps minimum, from the clock at a register clock pin of the block
   * - Input drive
     - BUFx2_ASAP7_75t_R
   * - Output load
     - 3.898 fF

The port delays are given from the clock arrival at one register clock pin
of the block (``-reference_pin``), because the neighbouring units hang on the
same clock tree and their flops see about the same insertion delay. Before
clock tree synthesis that arrival is zero, so synthesis and placement are
timed as before. After it, the launch of every input and the capture of every
output move with the clock tree, and the hold check of an input sees only the
skew between two flops of the tree, 50 ps of neighbour clock-to-output and
wire, and the 20 ps uncertainty. With the delays taken from the ideal clock
edge, every input that reaches a flop through a few gates missed hold by about
the insertion delay. A block without registers falls back to the clock edge.

Before placement the reset net is not buffered, so ``make synth`` sets a
false path from ``rst_n`` and times data pins only. After placement the flow
buffers the reset and times it like any other input.

Memories over 4,096 bits are mapped to the ASAP7 fakeram macros through
``rtl/common/mld_ram_sp.v`` with ``MLD_ASAP7_MACROS`` defined.

Full-size synthesis
-------------------

Run ``make synth``. Each block is synthesized flat by ``syn/synth/synth_block.sh``
and timed against the SS RVT libraries. The mapper is given the port drive
and the flop load, so high-fanout nets are buffered before timing. Resource
sharing is skipped, because it puts muxes in front of shared operators and
did not finish on mld_cse. A flop whose own net carries the ``keep``
attribute is kept, so the replicated selects of mld_acc and mld_chk_lane are
not merged back into one flop. The run fails, after the remaining blocks have
been run, when a block fails to synthesize, when its report lacks a section,
when a block has no results, or when a black box of one block is not
synthesized as a block of its own. The results are written to
``build/synth/``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``<block>/cells.rpt``
     - cell count and area by cell type
   * - ``<block>/sta.rpt``
     - worst slack, TNS, ten worst endpoints and the critical path
   * - ``<block>/summary.txt``
     - one line per block, with the commit it was synthesized from
   * - ``summary.txt``
     - all blocks, the per-unit totals and the ten worst endpoints of every unit

The whole design is too large to synthesize flat on the shared machine, so
it is split at repeated modules. ``syn/synth/blocks.txt`` lists the 22
blocks, their parameters, the modules they leave as black boxes and how many
times each occurs in the design (35 checker lanes, 33 post-processor lanes,
33 window MACs, 32 window checks, 32 window sum lanes, 32 checksum chain
stages, 34 weight sum columns, 32 check row lanes, 31 narrow and 4 wide
array columns). The top-level shell holds ``mld_top``
with every unit left as a black box, so the blocks cover the whole design. A
unit shell is the unit with its repeated module left as a black box. Paths
into and out of a black box are not timed in the shell, so they appear only
in the leaf block.

mld_cse and the mld_vpu shell are split at their window modules, because
flat they did not finish. The 32 window sum lanes of mld_cse come to about
720,000 cells (22,487 cells each in ``make syn-unit``), and the window MACs
and window checks add about 830,000 cells to the mld_vpu shell (7,822 and
17,842 cells each). The read port of a window sum
lane runs straight from the mld_cse inputs to its outputs, so the leaf block
times it with the full port budgets.

With its window sum lanes as black boxes, the mld_cse shell still did not
finish, because it held 202 FP32 adders: 64 in the weight chains, six that
combine the chains, two four-sum accumulators (mld_cse_acc4) in each of the
34 weight sum columns and in each of the 32 activation lanes. One adder is
1,670 cells and one accumulator 2,623 cells (``make syn-unit`` with
``syn/cse_fadd.f`` and ``syn/cse_acc4.f``), so the
shell came to about 500,000 cells, twice the largest block that had
finished. The chain stage, the weight sum column and the check row lane are
now modules of their own (mld_cse_cstage, mld_cse_wcol, mld_cse_alane), and
each is a block. As for the other black boxes, a path between one of them
and the shell is timed only in the leaf block, against the port budgets.

The mld_vpu shell needed no change. It comes to 516,537 cells, 77,681 of
them flops, and took 82 minutes on the loaded machine. An earlier attempt had been stopped after
about 15 minutes, still in generic mapping.

You can rerun one block with ``make synth-<block>``. Each block copies the
RTL of its commit into ``build/synth/src-<commit>``, so two blocks of
different commits can run at once.

The table below was measured block by block with ``make synth-<block>``
(slow corner, 2500 ps) on the commits given. Between those commits the
checker and accumulator RTL changed only by an unused wire, and
``e2aa82f45b65`` merges newer mld_rcv, mld_spm, mld_dma and mld_top sources.
``dba201bd2f77`` holds mld_saf with its shadows and their record and count compares, ``6eef4511e7b5`` splits
mld_vpu into its tile table, lanes and row checks, ``b79bda779754`` splits the
FP datapaths out of mld_cse and ``7ddc33cbb24f`` pipelines its integer weight
sum. The mld_chk_lane run still used resource sharing, the other runs did not.
Cells and area are per block, and area
includes the fakeram macros. Slack is the worst setup slack of one block.
The runtime is the wall time of synthesis and timing on the loaded machine.

.. list-table::
   :header-rows: 1

   * - Block
     - Count in design
     - Commit
     - Cells
     - Area (um2)
     - WNS (ps)
     - TNS (ps)
     - Runtime (s)
   * - mld_saf
     - 1
     - ``dba201bd2f77``
     - 19,324
     - 2,691
     - 413
     - 0
     - not recorded
   * - mld_rcv
     - 1
     - ``e2aa82f45b65``
     - 14,478
     - 2,175
     - 850
     - 0
     - 44
   * - mld_cmd
     - 1
     - ``e2aa82f45b65``
     - 45,312
     - 6,754
     - 122
     - 0
     - 218
   * - mld_dma
     - 1
     - ``e2aa82f45b65``
     - 86,659
     - 13,036
     - 449
     - 0
     - 142
   * - mld_spm
     - 1
     - ``e2aa82f45b65``
     - 58,350
     - 222,870
     - 718
     - 0
     - 156
   * - mld_feed
     - 1
     - ``e2aa82f45b65``
     - 244,926
     - 40,991
     - 706
     - 0
     - 1,869
   * - mld_acc
     - 1
     - ``807f61360c4a``
     - 153,576
     - 54,427
     - 156
     - 0
     - 894
   * - mld_chk shell
     - 1
     - ``807f61360c4a``
     - 184,996
     - 27,715
     - 41
     - 0
     - 833
   * - mld_chk_lane
     - 35
     - ``6ec5a951d8b6``
     - 31,863
     - 4,195
     - 110
     - 0
     - 112
   * - mld_vpu_lane
     - 33
     - ``e2aa82f45b65``
     - 15,840
     - 2,163
     - 538
     - 0
     - 571
   * - mld_cse_win_lane
     - 32
     - ``32fa8c48c0ef``
     - 22,487
     - 2,897
     - 425
     - 0
     - 108
   * - mld_cse shell
     - 1
     - ``7ddc33cbb24f``
     - 81,163
     - 13,087
     - 742
     - 0
     - 795
   * - mld_cse_cstage
     - 32
     - ``b79bda779754``
     - 3,500
     - 457
     - 345
     - 0
     - 150
   * - mld_cse_wcol
     - 34
     - ``b79bda779754``
     - 5,837
     - 826
     - 525
     - 0
     - 113
   * - mld_cse_alane
     - 32
     - ``b79bda779754``
     - 6,081
     - 821
     - 381
     - 0
     - 36
   * - mld_vpu shell
     - 1
     - ``6eef4511e7b5``
     - 516,537
     - 92,143
     - 284
     - 0
     - 4,968
   * - mld_vpu_wmac
     - 33
     - ``32fa8c48c0ef``
     - 8,063
     - 1,093
     - 337
     - 0
     - 39
   * - mld_vpu_wchk
     - 32
     - ``32fa8c48c0ef``
     - 18,533
     - 2,624
     - 339
     - 0
     - 94
   * - mld_pea shell
     - 1
     - ``e2aa82f45b65``
     - 8,095
     - 2,374
     - 1808
     - 0
     - 22
   * - mld_pea_col, narrow
     - 31
     - ``e2aa82f45b65``
     - 105,406
     - 14,218
     - 242
     - 0
     - 377
   * - mld_pea_col, wide
     - 4
     - ``e2aa82f45b65``
     - 138,059
     - 18,424
     - 60
     - 0
     - 1,484
   * - mld_top shell
     - 1
     - ``e2aa82f45b65``
     - 17
     - 1
     - 2321
     - 0
     - 14

With every block multiplied by its count, the 22 blocks come to about 7.37
million cells and 1.27 mm2 (1.01 mm2 without the fakeram macros of mld_spm,
mld_acc and the post-processor input buffer). mld_cse is about 1.31 million
cells. The array alone is about 3.83 million cells and the
checker about 1.30 million. Every block that finished meets 400 MHz before placement. The
worst slack of the design is +41 ps, in the mld_chk shell.

Checker and accumulator timing
------------------------------

The checker shell, the checker lane and the accumulator now meet 400 MHz
before placement. The table lists the runs of this work, in order. The three
lane runs used resource sharing.

.. list-table::
   :header-rows: 1

   * - Block
     - Commit
     - WNS (ps)
     - Worst path
   * - mld_chk_lane
     - ``35f276d29724``
     - -266
     - input ``lane_value`` through the first stage of the running adder
   * - mld_chk_lane
     - ``206c45ab4481``
     - -128
     - input ``lane_row`` through the 40-bit INT sum, and the threshold add (-18)
   * - mld_chk_lane
     - ``6ec5a951d8b6``
     - 110
     - first stage of the pair adder
   * - mld_chk shell
     - ``807f61360c4a``
     - 41
     - ``derive_role_q`` through the column rank chain into ``plan_total_q``
   * - mld_acc
     - ``807f61360c4a``
     - 156
     - ``take_sum_lane_p2`` of one lane through its adder's first stage

The lane registers the row value before its running adder and its 40-bit
sum, and the threshold comparator adds the two terms of its bound over two
stages. That stage moves the verdict by one cycle (doc/chk.rst). In mld_acc
every select that reaches all lanes is kept once per lane, a first-pass row
is forwarded into the stage 2 register so that the adder loop passes a single
2:1 select, and the bank of a read comes from a register loaded from the
incoming tag. The accumulator latencies are unchanged.

Checksum encoder timing
-----------------------

The first run of the mld_cse shell without its FP adders missed 400 MHz.
The table lists the runs in order.

.. list-table::
   :header-rows: 1

   * - Block
     - Commit
     - WNS (ps)
     - Worst path
   * - mld_cse shell
     - ``b79bda779754``
     - -2,468
     - input ``feed_cse_wrow`` through the 32-term integer weight sum into the first delay stage, and ``pass_int_q`` through one buffer to 160 check row outputs (-317)
   * - mld_cse shell
     - ``7ddc33cbb24f``
     - 742
     - the adder that combines the two chain pairs

The integer weight sum of a row is now formed from the registered row in two
stages, four sums of eight columns and then their total, and enters the
delay line at its third stage. The sums leave the delay line in the same
cycle as before, so the latency of the weight rows is unchanged. Every lane
of the check rows has its own copy of the pass format flop, kept apart in
synthesis.

Window sum timing
-----------------

The read port of mld_cse_win_lane selects a finished sum by tap and returns
it as a wide operand within the cycle, between the port budgets of 500 ps on
each side. An INT8 sum used to be converted to INT16 after the select, which
left 56.5 ps with buffered nets and missed by 5 ps in an earlier run
without the port drive and flop load. The lane now converts the final sum of every tap to
INT16 as the adder writes it and keeps it in 18 registers of 16 bits beside
the FP32 entries, so an INT8 read only selects. The latency is unchanged.
``make syn-unit SYN_TOP=mld_cse_win_lane SYN_FILES=syn/cse_win_lane.f
SYN_SDC=syn/pnr/constraint.sdc`` gives the results below (slow corner,
before placement).

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells
     - Worst slack
     - Read port slack
   * - INT16 conversion after the select
     - 20,729
     - +56.5 ps
     - +56.5 ps
   * - INT16 copy written with the sum
     - 22,487
     - +507.2 ps
     - +844.9 ps

Both runs give the mapper the port drive and flop load. The worst path of
the new lane runs from ``add_index_b`` through an adder's alignment.

Window sum and weight stores
----------------------------

The window sums (``sum_q`` and ``abs_q`` of mld_cse_win_lane, 73,728 flops
at the full size) and the depthwise weight store (``raw_q`` of mld_vpu_wgt,
18,432 flops) are read at one index across all lanes, so each could be one
wide memory. They stay in flops, because a single-port macro serves one
access per cycle and both stores take more:

* A window sum lane reads two partial sums and writes the adder result in
  the same cycle while it combines the partial sums of a tap, and mld_vpu
  reads a finished sum through the read port at any time.
* The weight store takes a response row, and in the same cycle the window
  stream reads one tap row and the tap sum adder reads another. The stream
  read is combinational, where a macro gives its data one cycle later.

The table compares the storage area of both choices. The flop area counts
DFFHQNx1_ASAP7_75t_R (0.2916 um2) per bit without the write and read
multiplexers. The macro area is the ``area`` of the fakeram liberty file,
with one copy of the store per access in a cycle. For the weight store a
copy per slot also works, because a slot's rows are written and summed
before its stream starts.

.. list-table::
   :header-rows: 1

   * - Store
     - Flops
     - Flop area (um2)
     - Macro choice
     - Macro area (um2)
   * - Window sums, 36 entries of 2,048 bits
     - 73,728
     - 21,499
     - four copies of 74 fakeram7_64x28 (or 8 fakeram7_64x256)
     - 22,273 (48,557)
   * - Depthwise weights, 36 rows of 512 bits
     - 18,432
     - 5,375
     - one copy of 19 fakeram7_64x28 (or 2 fakeram7_64x256) per slot
     - 5,719 (12,139)

The smallest macros are 64 words deep, so a store of 36 entries or of 9 rows
per slot leaves most of each macro unused. The flop stores are the cheaper
choice and are kept.

Unit layout
-----------

Run ``make pnr`` to lay out every unit in ``syn/pnr/units.txt``, or
``make pnr-<unit>`` for one of them. You can run two units at once with
``make -j 2 pnr``. Every unit uses the template ``syn/pnr/config.mk`` with its
own top module, parameters, core utilization and placement density from
``syn/pnr/units.txt``. The flow runs with ``NUM_CORES=2`` and writes its
work folders to ``build/pnr/<unit>/``.

After routing, ``syn/pnr/report_unit.tcl`` reads the final database with the
extracted parasitics and reports the setup and hold slack at both corners,
the cell count and area, and any signal net left without wires. The router
DRC count is the last count in the detailed-route log. A unit passes when
every net is routed, the DRC count is zero and no setup or hold slack is
negative at either corner. ``make pnr-summary`` collects
``build/pnr/<unit>/summary.txt`` into ``build/pnr/summary.txt``.

The array is laid out by its PE (mld_pe_narrow and mld_pe_wide). The column
(mld_pea_col at ROWS=8, about 26,000 cells) is in the unit list, but it has
not been laid out yet.

The table below was measured with ``make pnr-<unit>``. Slack is in ps,
area in um2 and runtime is the wall time of the flow on a shared machine.
Hold is the worst hold slack at each corner, and every TNS was zero.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - WC WNS
     - BC WNS
     - WC hold
     - BC hold
     - DRC
     - Unrouted
     - Runtime (s)
   * - mld_saf (ROWS=8, DCOLS=8)
     - 11,471
     - 1,426
     - 785
     - 1,468
     - 38
     - 17
     - 0
     - 0
     - 5,503
   * - mld_pe_narrow
     - 4,242
     - 534
     - 547
     - 1,330
     - 2.6
     - 10.9
     - 0
     - 0
     - 3,766
   * - mld_pe_wide
     - 5,393
     - 661
     - 268
     - 1,195
     - 4.9
     - 11.3
     - 0
     - 0
     - 1,512

All three units pass. mld_saf and mld_pe_narrow were laid out from commit
``1ea2fc4b36f3`` and mld_pe_wide from ``c4f921012dcf``.

Safety monitor layout
---------------------

mld_saf at the reduced size has about 4,100 input pins, the state taps of the
units it shadows, and most of them reach a flop through a few gates. Its die
is therefore sized by its pins (20% utilization in ``syn/pnr/units.txt``),
and the clock tree spans the whole die. ``make pnr-saf`` on commit
``323c62ef36d1`` builds a tree of 143 buffers to 2,058 sinks, with a network
latency of 159 to 288 ps (``make pnr-hold-saf``).

With the port delays taken from the ideal clock edge, every such input missed
hold by about that latency, and the earlier layout stopped when hold repair
reached its limit of 4,020 buffers. With the delays taken from a register
clock pin (Constraints), clock tree synthesis finds 18 hold endpoints and
inserts 18 buffers.

``make pnr-hold-saf`` times the netlist after clock tree synthesis both ways,
with placement parasitics, and gives the results below. The figures are for
mld_saf as it is on commit ``323c62ef36d1``, before its ports change for the
new duplicated valids and abort-drain bounds.

.. list-table::
   :header-rows: 1

   * - Port delays from
     - Hold endpoints
     - WC hold WNS (ps)
     - BC hold WNS (ps)
   * - register clock pin
     - 0
     - 15.0
     - 0.2
   * - ideal clock edge
     - 2,330
     - -236.5
     - -155.2

After global routing the flow found no setup or hold violation, with a clock
slack of +545.6 ps (``make pnr-saf``, log ``5_1_grt.log``). Detailed routing
had finished its first pass with 4,451 violations and was still running when
the work ended, so mld_saf with its shadows has no routed figures yet.

Gate-level reset check
----------------------

Run ``make gate-level`` to start the synthesized safety monitor
(``build/synth/saf/mld_saf.v``) from X in Icarus Verilog with the ASAP7 cell
models. The testbench holds every input unknown and then idle while
``rst_n`` is asserted, releases reset and checks on every cycle that the
valid, fatal, nonfatal, cause and alarm outputs are known. It also checks that
the idle monitor raises no alarm. It ends with ``TEST PASSED`` only when every
sample passes. The check passes on the full-size netlist, with all 23 control
bits known in each of the 36 samples. The same testbench fails on every
sample when ``rst_n`` is never asserted.

Gate-level simulation of the units
----------------------------------

Run ``make gls-<unit>`` to synthesize one unit of the reduced build to ASAP7
cells and run its own unit testbench against the netlist in Verilator, with
every flop starting from a random value. The same netlist is also started
from X in Icarus Verilog for a reset check. ``make gls`` runs every unit in
``syn/gls/units.txt``, prints their summaries and fails when any unit fails
or was not run. The SECDED and FIFO runs take about a minute each and are also part
of ``make test`` (``gls_common_secded`` and ``gls_common_fifo``). The other
units run only on request. Set ``GLS_REUSE=1`` to simulate the netlists of an
earlier run again without synthesis. The results are written to
``build/gls/<unit>/``, with one line in ``summary.txt``.

A unit passes only when all of the following hold:

* Its testbench prints its own ``TEST PASSED`` line in Verilator and exits
  without error.
* No control output of any of its netlists is X after reset in Icarus.
* Where its testbench compiles in Icarus (SECDED and FIFO, marked in the
  last column of ``syn/gls/units.txt``), it also passes there.

A unit whose testbench cannot be built, whose ports do not match, or whose
simulation times out (``GLS_TIMEOUT``, 3,600 s by default) fails. Every
process of the Verilator build is limited to ``GLS_MEM_MB`` of virtual
memory (8,000 MB by default), and a build that runs out fails with that
reason.

Netlists
~~~~~~~~

``syn/gls/gls_unit.sh`` synthesizes each module of the unit at the
parameters its testbench uses (ROWS=8, DCOLS=8, SPM_KIB=64, AW=40), with the
Yosys steps and slow-corner libraries of ``make synth``. Modules that a
testbench instantiates beside the unit (``mld_acc_fadd``, ``mld_chk_cmp``
and ``mld_saf_sh_slot``) are synthesized too, so no RTL is left in the
simulation. The fakeram macros stay black boxes, and
``scripts/gls_fakeram.py`` writes their simulation models. A model drives X
on its read data in every cycle without a read, which becomes a random value
in Verilator. ``scripts/gls_shim.py`` renames each netlist and writes a
module with the RTL name that picks the netlist by its parameters. It stops
the simulation when a testbench asks for parameters that no netlist was
built for. The shim delays every output by 10 ps, as a clock-to-output time,
so a testbench that samples on the clock edge sees the value from before the
edge, as it does in RTL.

Cell models for Verilator
~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator reads cell models that ``scripts/gls_cell_models.py`` generates
from the same liberty files with Yosys (``read_liberty -ignore_miss_func``,
then ``write_verilog``). They are written to
``build/gls/<unit>/cells/asap7_cells.v`` on every run and are not committed.
Before any unit uses them, the script builds a chain of 64 flops (alternately
``DFFASRHQNx1`` and ``DFFHQNx1``, each followed by an inverter) and checks
that one pulse moves exactly one stage per clock.

The PDK models (``platforms/asap7/verilog/stdcell``) are not used in
Verilator. Verilator 5.052 builds them with ``--timing``, accepting their UDP
tables and ignoring their specify blocks, but their flops do not behave as
flops there. In the chain check, the pulse moves two stages per clock,
passing through every ``DFFASRHQNx1``. With the PDK models the rcv testbench
failed with 2,137 errors, and it passed on the same netlist with the liberty
models. Each of the 44 cell types of the rcv netlist agreed with its liberty
model when driven alone, so the fault shows only where one flop feeds
another on the same clock edge, as in the chain check. Icarus keeps the PDK models, because only their UDPs give X.

Random start
~~~~~~~~~~~~

The testbench is built with ``--x-assign unique`` and ``--x-initial
unique`` and run with ``+verilator+rand+reset+2`` and the seed of its RTL
unit test, so every flop and every fakeram word starts from a random value.
Verilator has two states, so it cannot show X. That is left to the reset
check in Icarus.

Signals inside a unit
~~~~~~~~~~~~~~~~~~~~~

Several testbenches read or write signals inside the unit, which a flat
netlist does not have under those names. ``syn/gls/probes.txt`` lists them
per unit, and they are brought out as follows:

* A signal that is read is kept through synthesis (the ``keep`` attribute,
  set after flattening). The shim rebuilds its scope, for example
  ``u_shadow.sh_job_state``, and drives it from the netlist wire with the
  same 10 ps delay as an output. Keeping the probes adds cells, so the rcv
  netlist has 12,591 cells instead of 12,361.
* For ``rams`` (spm and acc, whose testbenches flip stored bits), the shim
  moves every fakeram macro out of the netlist, leaving its pins as ports. It
  then rebuilds each ``mld_ram_sp`` as one model at the RTL path (for
  example ``g_bank[1].u_ram``) whose ``mem`` holds the whole word, so a bit
  flipped by the testbench is the bit the netlist reads. A word split over
  several macros is rebuilt from all of them, and the run stops when the
  macros of one word are not driven alike. The Icarus reset check uses the
  netlist with its macros in place.

An array such as ``u_job.index`` of cmd is written ``PATH:WORDS`` in
``syn/gls/probes.txt``. Synthesis flattens it into one wire with word 0 in
the low bits, and the shim splits it back into words.

The spm and dma testbenches also bind RTL checkers into the unit
(``dv/spm/mld_spm_chk.sv`` and ``dv/dma/mld_dma_chk.sv``). Their
assertions read signals inside the RTL modules, including modules such as
``mld_dma_stage`` that no longer exist in a flat netlist, so both files are
left out of the netlist runs and their assertions are not checked there.
The AXI protocol checker of dma reads only ports, but it shares its file
with the others and is left out with them.

Port checks
~~~~~~~~~~~

The run stops when a cell model contains an initial statement, when a
netlist contains an initial block, a register initial value or an unmapped
generic cell, and when an input of the unit is left open. An output that the
testbench leaves open is allowed, as in the RTL test. Netlist ports keep
their RTL widths, so a testbench signal of another width (``saf_cause`` of
cmd, 8 bits on a 32-bit port) is the same in the RTL test. It is reported in
the run log but does not stop the run.

Reset check in Icarus
~~~~~~~~~~~~~~~~~~~~~

Every netlist with ``clk`` and ``rst_n`` also runs a reset check, written by
``scripts/gls_reset_tb.py``, in Icarus with the PDK cell models and
``-gno-specify``. Every flop of those models is a UDP without an initial
statement, so it reads X until it is reset or loaded. All inputs are held at
zero, reset is asserted for 8 cycles and the netlist then idles for 2,000
cycles. The check fails when a one-bit control output (a name containing
valid, ready, err, alarm, fatal, done, busy, irq, abort, grant, stall or
_dup) is X in any cycle after reset. It also reports how many flops are
still X and which wider outputs are X. These counts are for information,
because data registers without reset are allowed.

The FIFO testbench compares ``count``, ``out_valid`` and ``in_ready`` with
``!=``, which lets an X pass in Icarus. The shim therefore also checks the
outputs named in the ``known outputs`` column of ``syn/gls/units.txt`` on
every clock edge with ``rst_n`` high, and the Icarus run fails on any X.

Results
~~~~~~~

The table below was measured with ``make gls-<unit>`` on the shared machine,
which was heavily loaded, so build times vary by a factor of ten between
runs. Cells and flops are for all netlists of the unit, probes included.
Times are wall time. Memory is the peak resident size of the Verilator build.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Synthesis (s)
     - Verilator build (s / MB)
     - Simulation (s)
     - Unit testbench in Verilator
     - Reset check in Icarus
     - RTL commit
   * - common_secded
     - 263
     - 0
     - 10
     - 28 / 306
     - 4
     - pass
     - none (no flops)
     - a9da259
   * - common_fifo
     - 1,453
     - 315
     - 12
     - 34 / 305
     - 2
     - pass
     - pass
     - a9da259
   * - rcv
     - 12,591
     - 2,006
     - 19
     - 71 / 496
     - 2
     - pass
     - pass
     - 420f62e
   * - saf
     - 20,480
     - 2,732
     - 24
     - 2,126 / 715
     - 2
     - pass
     - pass
     - 420f62e
   * - acc
     - 51,347
     - 6,998
     - 53
     - 657 / 1,449
     - 29
     - pass
     - pass
     - a9da259
   * - spm
     - 63,266
     - 7,086
     - 188
     - 600 / 1,861
     - 453
     - pass
     - pass
     - a9da259
   * - dma
     - 85,838
     - 17,302
     - 64
     - 1,582 / 2,337
     - 62
     - pass
     - pass
     - a9da259
   * - cmd
     - 60,053
     - 10,393
     - 126
     - 409 / 2,063
     - -
     - not finished (stopped after 22 min)
     - pass
     - a9da259
   * - chk
     - 484,899
     - 57,099
     - 1,066
     - -
     - -
     - not run (build stopped after 20 min at 5,259 MB)
     - pass
     - a9da259

The dma, cmd and chk rows are from the RTL of main at ``a9da259``, while
changes to mld_chk and mld_dma are still under way. The dma testbench passes
without its bound checkers, as described above. The cmd testbench built in
409 s with 2,063 MB, but its simulation had printed no result after
22 minutes on the loaded machine and was stopped, so cmd has no testbench
result. The chk netlists (mld_chk with 475,634 cells and its two side
modules) pass the reset check. Their Verilator build was still inside
Verilator itself after 20 minutes, at 5,259 MB resident, and was stopped
before the C++ compile, so chk has no testbench result.

The top-level tests were not run on netlists. A top level built from unit
netlists would also need the feed, cse, pea and vpu units synthesized, which
have no gate-level setup yet. The chk build alone held 5,259 MB before its
C++ compile began, and the other units need 0.5 to 2.3 GB each (table
above), so a Verilator build of the whole reduced top level on netlists is
expected to exceed the 8 GB that one run may take on the shared machine.
That build was not attempted, so no figure for it was measured.

Not run
-------

The following was not run or did not finish:

* Whole-design synthesis in one run was not attempted. The blocks add up to
  about 7.4 million cells, which would not fit in the memory of the shared
  machine.
* The layout of mld_rcv, mld_pea_col and every larger unit was not run. On
  the shared machine a 5,000-cell unit takes 25 to 90 minutes.
