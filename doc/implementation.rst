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
``syn/pnr/units.txt``. A dash in the parameter column builds the module with
its own defaults, as for the leaves below. A unit that needs other flow
settings has them in ``syn/pnr/unit_<unit>.mk``, which the template includes
last. The flow runs with ``NUM_CORES=2`` and writes its work folders to
``build/pnr/<unit>/``. Set ``MLD_LAST_STAGE=grt`` (or ``floorplan``,
``place``, ``cts``) to stop after that stage, for example to read the pin
placement and the congestion report before a long detailed route. Such a
run writes no summary.

After routing, ``syn/pnr/report_unit.tcl`` reads the final database with the
extracted parasitics and reports the setup and hold slack at both corners,
the cell count and area, and any signal net left without wires. The router
DRC count is the last count in the detailed-route log. A unit passes when
every net is routed, the DRC count is zero and no setup or hold slack is
negative at either corner. ``make pnr-summary`` collects
``build/pnr/<unit>/summary.txt`` into ``build/pnr/summary.txt``.

A unit too large to lay out whole is laid out by its repeated leaf modules.
About 60,000 cells fill the memory of the shared machine in detailed routing,
and about 30,000 cells route in an hour. The
leaves have no parameters, so they are the same at both sizes.

.. list-table::
   :header-rows: 1

   * - Leaf
     - Unit
     - Count at full size
     - Cells at full size (``make synth``)
   * - mld_pe_narrow, mld_pe_wide
     - mld_pea
     - 31 and 4 columns of 32
     - 4,242 and 5,393 (laid out)
   * - mld_pea_col (ROWS=8)
     - mld_pea
     - 11 in the reduced build
     - about 26,000 at ROWS=8
   * - mld_chk_lane
     - mld_chk
     - 35
     - 31,863
   * - mld_vpu_lane
     - mld_vpu
     - 33
     - 15,840
   * - mld_vpu_wmac
     - mld_vpu
     - 33
     - 8,063
   * - mld_vpu_wchk
     - mld_vpu
     - 32
     - 18,533
   * - mld_cse_win_lane
     - mld_cse
     - 32
     - 22,487
   * - mld_cse_cstage
     - mld_cse
     - 32
     - 3,500
   * - mld_cse_wcol
     - mld_cse
     - 34
     - 5,837
   * - mld_cse_alane
     - mld_cse
     - 32
     - 6,081

The shells of mld_chk, mld_vpu and mld_cse, with their leaves as macros,
have not been laid out. The stock flow builds such a block only from leaf
abstracts that it has routed first, and only mld_cse_wcol, mld_cse_alane,
mld_cse_cstage and mld_vpu_wmac of these leaves have been routed so far.

The table below was measured with ``make pnr-<unit>``. Slack is in ps,
area in um2 and runtime is the wall time of the flow on a shared machine.
Hold is the worst hold slack at each corner. Every setup TNS was zero, and
so was every hold TNS but the two given below.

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
   * - mld_rcv (ROWS=8, DCOLS=8, SPM_KIB=64, AW=40)
     - 16,176
     - 2,072
     - 314.0
     - 1,096.9
     - 33.4
     - -6.1
     - 0
     - 0
     - 4,674
   * - mld_cse_wcol
     - 7,500
     - 996
     - 503.4
     - 1,281.1
     - 38.2
     - -1.2
     - 0
     - 0
     - 1,255
   * - mld_cse_alane
     - 7,489
     - 983
     - 569.5
     - 1,312.5
     - 28.1
     - 18.1
     - 0
     - 0
     - 745
   * - mld_cse_cstage
     - 4,719
     - 592
     - 576.0
     - 1,333.9
     - 40.5
     - 21.8
     - 0
     - 0
     - 626
   * - mld_vpu_wmac
     - 9,617
     - 1,269
     - 692.1
     - 1,643.1
     - 16.4
     - 17.3
     - 0
     - 0
     - 936

mld_saf (before its shadows were added) and mld_pe_narrow were laid out from
commit ``1ea2fc4b36f3``, mld_pe_wide from ``c4f921012dcf``, mld_rcv from
``897351ffc429``, mld_cse_wcol from ``75e8504653da``, mld_cse_alane from
``e66d04cefc50`` and mld_cse_cstage and mld_vpu_wmac from
``d89ff914c3fd``. The RTL of the last four commits is that of
``420f62ea2118``. mld_saf, mld_pe_narrow, mld_pe_wide, mld_cse_alane,
mld_cse_cstage and mld_vpu_wmac pass. The last three were laid out with the
hold margin below. The run of
mld_cse_alane was lost in its first detailed-route pass and resumed from
its global route, so its runtime covers only the detailed route and the
report, and the stages before them took 278 s.

mld_rcv and mld_cse_wcol are routed without a DRC violation but fail hold at the
fast corner, with a hold TNS of -171.6 ps and -4.0 ps. In both, every
failing path runs from a flop straight to an output port (``rcv_iss_tile``
and ``wc_int_sum``), against the -50 ps minimum output delay. Hold was
repaired after clock tree synthesis and global routing with the
global-route parasitics, and those paths lost up to 6 ps when the extracted
parasitics replaced them. The template now repairs hold with 20 ps to spare
(``HOLD_SLACK_MARGIN`` in ``syn/pnr/config.mk``, from commit
``e66d04cefc50``). Neither unit has been laid out again with the margin,
and the three units laid out with it since meet hold at both corners.
The runtime of mld_rcv includes 1,601 s of synthesis, which took 50 s on the
same RTL when the machine was less loaded.

The attempts below did not finish. Each stopped in detailed routing, and
the violation count is the last one that the router printed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Attempt
     - Commit
     - Stage reached
     - Violations
     - Why it stopped
   * - mld_pea_col (ROWS=8)
     - 1
     - ``420f62ea2118``
     - first detailed-route pass, 70%
     - 2,370
     - killed by the kernel when the shared machine ran out of memory (peak 7.65 GB)
   * - mld_rcv
     - 1
     - not recorded
     - second pass
     - 4,706 after the first pass
     - stopped for time
   * - mld_saf (with shadows)
     - 1
     - ``323c62ef36d1``
     - second pass
     - 4,451 after the first pass
     - stopped for time
   * - mld_saf (with shadows)
     - 2
     - ``ba8c2c42cbb3``
     - first detailed-route pass, 60%
     - 2,287
     - stopped for time, at 11.6 GB

mld_pea_col (31,547 instances, 310 pins) placed at 45% utilization, passed
clock tree synthesis with 14 hold buffers and global routing with 6 more, no
overflow on any layer (M2 28%, M3 24%) and a clock slack of +474 ps
(``make pnr-pea_col``, log ``5_1_grt.log``). Its memory grew to 7.1 GB by 70%
of the first detailed-route pass, so a second attempt needs about 8 GB free
beside the other layouts.

Detailed routing of mld_rcv
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr-rcv`` with ``MLD_LAST_STAGE=grt`` and then the full route, on
commit ``abbe2d514257`` (the RTL of ``420f62ea2118``), gave the figures
below. The run was stopped in the second pass.

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - Die, utilization
     - 68.7 um on a side, 45%, 13,744 instances
   * - Pins
     - 974 on 2,800 slots of M4 and M5 (35%)
   * - Flops
     - 2,007 DFFASRHQNx1, each with its own TIEHI cell on the set pin
   * - Global routing
     - no overflow, M2 38%, M3 32%, M4 10%, M5 3%, clock slack +320.5 ps
   * - First detailed-route pass
     - 4,706 violations in 24 minutes, 4.8 GB

The violations of the first pass by rule and layer were these.

.. list-table::
   :header-rows: 1

   * - Rule
     - M1
     - M2
     - M3
     - M4
     - M5
     - Vias
   * - eolKeepOut
     - 0
     - 1,938
     - 106
     - 49
     - 0
     - 0
   * - Recheck
     - 0
     - 806
     - 474
     - 69
     - 7
     - 0
   * - Short
     - 0
     - 396
     - 56
     - 2
     - 5
     - 4 (V2, V3)
   * - EOL
     - 0
     - 312
     - 36
     - 12
     - 0
     - 0
   * - Metal spacing
     - 93
     - 104
     - 208
     - 8
     - 0
     - 0
   * - Cut spacing
     - 0
     - 0
     - 0
     - 0
     - 0
     - 21 (V3, V4)

Nine in ten violations are on M2 and M3, and the pin layers M4 and M5 have
under 3%. Global routing left every layer below 40%, and the first 20% of
the pass routed without a violation. The violations are therefore local to
the packed rows, where the router must reach the pins of neighbouring cells
on M2 through the ASAP7 end-of-line keep-out, and not a shortage of tracks
or of pin slots. Every flop of mld_rcv has an asynchronous reset and maps to
DFFASRHQNx1, whose unused set pin takes a tie cell placed beside it, so the
rows hold more pins than the cell count suggests.

The second attempt keeps one free site on each side of every cell in
detailed placement and two in global placement
(``syn/pnr/unit_rcv.mk``), and lowers the utilization to 30% and the
placement density to 0.50 to make room for the padding. It was run from
commit ``897351ffc429``, whose RTL is that of ``420f62ea2118``. The passes
of its detailed route ended with the counts below.

.. list-table::
   :header-rows: 1

   * - Pass
     - mld_rcv, padded (violations)
     - mld_cse_wcol, not padded (violations)
   * - 1
     - 3,942
     - 2,054
   * - 2
     - 480
     - 268
   * - 3
     - 252
     - 120
   * - 4
     - 7
     - 11
   * - 5
     - 0
     - 0

The padding lowered the first pass by only 16%, and the M2 keep-out count
hardly moved (1,896 against 1,938). mld_cse_wcol, at 45% without padding,
converged in the same five passes. A first pass with thousands of
violations is therefore normal for these blocks, and the router clears them
in the following passes. The first attempts of mld_rcv and mld_saf were
stopped for time in their second pass. On the loaded machine the first pass
of mld_rcv took 24 minutes unpadded and 15 minutes padded, and its whole
detailed route took 34 minutes and 6.1 GB. The padding is kept, since it
lowers the first pass.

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

On commit ``323c62ef36d1`` the flow found no setup or hold violation after
global routing, with a clock slack of +545.6 ps (``make pnr-saf``, log
``5_1_grt.log``). Detailed routing had finished its first pass with 4,451
violations and was stopped for time, so mld_saf with its shadows has no
routed figures yet.

With the duplicated valids and drain bounds, mld_saf has 5,411 pins, and
3,224 of them reach no cell after synthesis removes the taps that no shadow
reads. At 20% utilization the die is 128 um on a side with 5,268 pin slots at
the default spacing of two tracks on M4 and M5, so pin placement stops
(PPL-0024). ``make pnr-saf`` with ``MLD_LAST_STAGE`` on commit
``abbe2d514257`` and 12% utilization gave the figures below.

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - Die, utilization
     - 164 um on a side, 12%, 23,189 instances
   * - Pins
     - 5,411 on 6,768 slots of M4 and M5 (80%), 2,187 of them with a load
   * - Tie cells
     - 2,687 TIEHI, most of them on the set pins of reset flops
   * - Global routing
     - no overflow, M2 10%, M3 9%, M4 4%, M5 2%
   * - Pin net wirelength (HPWL)
     - 122.5 mm, against 10.1 mm for the 974 pins of mld_rcv

Global routing has tracks to spare on every layer, and the pin layers carry
little of the demand. mld_saf has the same packed rows of reset flops and
tie cells as mld_rcv, so the second attempt uses the same padding
(``syn/pnr/unit_saf.mk``) at 12% utilization, which gives the pins their
slots, and a placement density of 0.45. It was run from commit
``ba8c2c42cbb3``, whose RTL is that of ``420f62ea2118``.

The second attempt passed clock tree synthesis with 33 hold buffers and
global routing with one more, no overflow (M2 15%, M3 16%) and a clock slack
of +471.4 ps. Its detailed route had reached 60% of the first pass with
2,287 violations after 32 minutes when the run was lost with the shell that
started it, at 00:00 UTC, and it was not started again for lack of time.
The count is in line with other units at the same point of the first pass
(1,809 for the first mld_rcv attempt at 60%, 2,370 for mld_pea_col at 70%),
and the routes of mld_rcv and mld_cse_wcol cleared such counts in five
passes. The die of 164 um on a side took 11.6 GB by then, against 10.5 GB
at half of the first pass without padding. The next attempt needs the machine to itself, or pins on
M6 and M7 as well, so that the die can shrink back to about 128 um.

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
cells and run its own unit testbench against the netlist in Icarus Verilog,
with every flop starting at X. ``make gls`` runs every unit in
``syn/gls/units.txt`` and prints their summaries. The SECDED and FIFO runs
take under a minute each and are also part of ``make test``
(``gls_common_secded`` and ``gls_common_fifo``). The other units take minutes
to synthesize and run only on request. Set ``GLS_REUSE=1`` to simulate the
netlists of an earlier run again without synthesis. The results are written
to ``build/gls/<unit>/``, with one line in ``summary.txt``.

``syn/gls/gls_unit.sh`` synthesizes each module of the unit at the
parameters its testbench uses (ROWS=8, DCOLS=8, SPM_KIB=64, AW=40), with the
Yosys steps and libraries of ``make synth``. The fakeram macros stay black boxes,
and ``scripts/gls_fakeram.py`` writes their simulation models. A model drives X
on its read data in every cycle without a read, so logic that uses an idle
macro output is caught. ``scripts/gls_shim.py`` renames each netlist and
writes a module with the RTL name that picks the netlist by its parameters.
It stops the simulation when a testbench asks for parameters that no netlist
was built for. The shim delays every output by 10 ps, as a clock-to-output
time, so a testbench that samples on the clock edge sees the value from
before the edge, as it does in RTL. The testbench is then compiled with the
ASAP7 RVT cell models of the flow (``platforms/asap7/verilog/stdcell``) and
``-gno-specify``. The unit passes only when its testbench prints its own
``TEST PASSED`` line and both checks below pass.

Icarus is a four-state simulator without random initialization, and the flop
of every cell model is a UDP without an initial statement, so every flop
reads X until it is reset or loaded. The reset check below shows it, as
every flop without a reset still reads X after four cycles in reset (16,518
of the 17,302 flops of mld_dma, for example). The run stops when a cell model contains
an initial statement, when a netlist contains an initial block, a register
initial value or an unmapped generic cell, and when a port of the testbench
is left unconnected or changes width.

The FIFO testbench compares ``count``, ``out_valid`` and ``in_ready`` with
``!=``, which lets an X pass. In a run by hand with ``rst_n`` held high from
time zero, it still printed ``TEST PASSED`` on the netlists. The shim
therefore also checks the outputs named in the last column of ``syn/gls/units.txt`` on every clock
edge with ``rst_n`` high, and the run fails on any X. With ``rst_n`` held high
this check flagged all four FIFOs from the first edge. In another run by hand,
one AND2 cell of the 16-entry FIFO changed to an OR2 made the testbench fail
with 782 errors.

Every netlist with ``clk`` and ``rst_n`` also runs a reset check,
written by ``scripts/gls_reset_tb.py``. All inputs are held at zero, reset is
asserted for 8 cycles and the netlist then idles for 2,000 cycles. The check
fails when a one-bit control output (a name containing valid, ready, err,
alarm, fatal, done, busy, irq, abort, grant, stall or _dup) is X in any
cycle after reset. It also reports how many flops are still X and which
wider outputs are X. These counts are for information, because data
registers without reset are allowed.

The table below was measured with ``make gls-<unit>`` on the shared machine,
with the RTL of commit ``1e9488f``. Cells and flops are for all netlists of
the unit. The FIFO test uses four netlists (12 bits wide, depths 1, 3, 4 and
16) and the SECDED test two (encoder and decoder). Times are wall time.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Synthesis (s)
     - Reset check (s)
     - Testbench (s)
     - Unit testbench
     - Reset check
     - Flops X after reset and idle
   * - common_secded
     - 263
     - 0
     - 6
     - none
     - 8
     - pass
     - none (no flops)
     - 0
   * - common_fifo
     - 1,453
     - 315
     - 9
     - 0
     - 19
     - pass
     - pass
     - 288 (FIFO data)
   * - dma
     - 85,838
     - 17,302
     - 56
     - 83
     - not run
     - does not compile
     - pass
     - 16,524
   * - spm
     - 63,202
     - 7,085
     - 145
     - 39
     - not run
     - does not compile
     - pass
     - 1,848
   * - rcv
     - 12,361
     - 2,006
     - 39
     - 9
     - not run
     - does not compile
     - pass
     - 0
   * - cmd
     - 60,131
     - 10,393
     - 134
     - 340
     - not run
     - does not compile
     - pass
     - 0
   * - chk
     - 476,232
     - 56,422
     - 874
     - 549
     - not run
     - does not compile
     - pass
     - 49,233
   * - acc
     - 49,366
     - 6,892
     - 121
     - 44
     - not run
     - does not compile
     - pass
     - 4,464
   * - saf
     - 19,866
     - 2,732
     - 56
     - 92
     - not run
     - does not compile
     - pass
     - 44 (FIFO data)

The reset check passed on every clocked netlist, with all of its control
outputs known in every cycle after reset. mld_rcv and mld_cmd reset every
flop. In mld_chk the count of unknown flops grows by 8,609 while it idles,
because registers without reset load from registers that are still X. Its
four control outputs stay known. The 44 unknown flops of mld_saf are the
entries of two FIFOs in its DMA shadows. In mld_dma one bit of ``dma_wr_state``
stays X, the drop flag of the W job queue head, which the DMA testbench
already leaves out of its reset check as payload.

Only the SECDED and FIFO testbenches compile in Icarus 13. The others use
SystemVerilog that Icarus does not support, and their runs fail at compile
time with the messages below. For acc and saf only the reset check has
results.

.. list-table::
   :header-rows: 1

   * - Unit
     - Unsupported in Icarus 13
   * - dma
     - concurrent assertions with implication in ``mld_dma_chk``, unpacked structs, ``automatic`` variables in static blocks, an unpacked array parameter
   * - spm
     - concurrent assertions in ``mld_spm_chk``, unpacked structs, unpacked array parameters, ``automatic`` variables in static blocks
   * - chk
     - unpacked structs (one holds a ``string``)
   * - rcv
     - unpacked structs, ``automatic`` variables in static blocks
   * - cmd
     - unpacked structs, ``automatic`` variables in static blocks, a ``foreach`` over two dimensions
   * - acc
     - an unpacked struct, a part-select of a function result
   * - saf
     - an ``automatic`` variable in a static block

Three testbenches also reach into the design, which a flat netlist does not
allow. The spm testbench flips bits in
``dut.g_bank[*].u_bank.g_lane[*].u_ram.mem`` and reads ``dut.u_scrub.word_q``
and ``dut.scrub_sweep_done``, the acc testbench counts ``dut.queue_push``,
and the saf testbench takes the shadow states from ``dut.u_shadow`` and the
shadow modules. To run these units, each testbench and checker needs an
Icarus version without those constructs (packed structs with the ``string``
fields moved out, static variables, procedural twins of the concurrent
assertions). These three also need their internal signals brought out to
ports, or their error injection moved to the fakeram models. A four-state
simulator with full SystemVerilog support would run the dma, chk, rcv and
cmd testbenches as they are.

The top-level smoke and repair tests were not run at the gate level. The
top-level testbench calls its memory model, scoreboard and reference model
through DPI-C and is built from classes with virtual interfaces, none of
which Icarus supports. The reduced mld_top was not synthesized flat
for this reason. For scale, its checker alone comes to 476,232 cells, for
which Yosys took 874 s and 2 GB.

Not run
-------

The following was not run or did not finish:

* Whole-design synthesis in one run was not attempted. The blocks add up to
  about 7.4 million cells, which would not fit in the memory of the shared
  machine.
* No unit larger than mld_pe_wide has been routed (Unit layout). On the
  shared machine a 5,000-cell unit takes 25 to 90 minutes.
