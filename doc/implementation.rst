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
     - 500 ps maximum, 50 ps minimum
   * - Output delay, every port
     - 500 ps maximum, -50 ps minimum
   * - Input drive
     - BUFx2_ASAP7_75t_R
   * - Output load
     - 3.898 fF

Before placement the reset net is not buffered, so ``make synth`` sets a
false path from ``rst_n`` and times data pins only. After placement the flow
buffers the reset and times it like any other input.

Memories over 4,096 bits are mapped to the ASAP7 fakeram macros through
``rtl/common/mld_ram_sp.v`` with ``MLD_ASAP7_MACROS`` defined.

Full-size synthesis
-------------------

Run ``make synth``. Each block is synthesized flat by ``syn/synth/synth_block.sh``
and timed against the SS RVT libraries. The mapper is given the port drive
and the flop load, so high-fanout nets are buffered before timing. A block
that fails to synthesize or whose report lacks a section fails the run, after
the remaining blocks have been run. The results are written to ``build/synth/``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``<block>/cells.rpt``
     - cell count and area by cell type
   * - ``<block>/sta.rpt``
     - worst slack, TNS, ten worst endpoints and the critical path
   * - ``<block>/summary.txt``
     - one line per block
   * - ``summary.txt``
     - all blocks, the per-unit totals and the ten worst endpoints of the design

The whole design is too large to synthesize flat on the shared machine, so
it is split at repeated modules. ``syn/synth/blocks.txt`` lists every block,
its parameters, the modules it leaves as black boxes and how many times it
occurs in the design. A unit shell is the unit with its repeated module left
as a black box. Paths into and out of a black box are not timed in the shell,
so they appear only in the leaf block. You can rerun one block with
``make synth-<block>``.

The table below was measured with ``make synth`` on commit ``1ea2fc4b36f3``
(slow corner, 2500 ps). Cells and area are per block. Slack is the worst
setup slack of one block.

.. list-table::
   :header-rows: 1

   * - Block
     - Count in design
     - Cells
     - Area (um2)
     - WNS (ps)
     - TNS (ps)
   * - mld_saf
     - 1
     - 8,227
     - 1,155
     - 944
     - 0
   * - mld_rcv
     - 1
     - 12,443
     - 1,837
     - -535
     - -4,575
   * - mld_cmd
     - 1
     - 45,242
     - 6,725
     - 69
     - 0
   * - mld_dma
     - 1
     - 86,329
     - 12,964
     - 521
     - 0
   * - mld_spm (64 fakeram7_2048x39)
     - 1
     - 57,832
     - 222,768
     - -250
     - -251,759
   * - mld_feed
     - 1
     - 245,053
     - 40,976
     - 663
     - 0
   * - mld_chk shell
     - 1
     - 169,765
     - 25,634
     - -680
     - -425,211
   * - mld_chk_lane
     - 35
     - 27,937
     - 3,519
     - -416
     - -4,432
   * - mld_vpu_lane
     - 33
     - 15,840
     - 2,163
     - 538
     - 0
   * - mld_pea shell
     - 1
     - 5,151
     - 1,301
     - 1,808
     - 0
   * - mld_pea_col, narrow
     - 31
     - 105,335
     - 14,213
     - 211
     - 0
   * - mld_pea_col, wide
     - 4
     - 138,221
     - 18,435
     - 58
     - 0

The array alone comes to about 3.82 million cells (0.51 mm2 of cell area) and
the checker to about 1.15 million.

The ten worst endpoints are all in the mld_chk shell:

.. list-table::
   :header-rows: 1

   * - Slack (ps)
     - Endpoint
   * - -680
     - ``plan_ckind_q[121]``
   * - -680
     - ``plan_ckind_q[191]``
   * - -680
     - ``plan_ckind_q[261]``
   * - -680
     - ``plan_ckind_q[51]``
   * - -673
     - ``plan_ckind_q[169]``
   * - -673
     - ``plan_ckind_q[239]``
   * - -673
     - ``plan_ckind_q[29]``
   * - -673
     - ``plan_ckind_q[99]``
   * - -670
     - ``plan_ckind_q[167]``
   * - -670
     - ``plan_ckind_q[237]``

They start at ``derive_slot_q`` and end in the check-kind plan registers. The
next worst are in mld_rcv (-535 ps into ``u_fsm.state_q`` and
``repair_pend_q``) and in mld_chk_lane (-416 ps into
``u_running.u_fadd.sum_s2``).

In mld_rcv the failing paths start at ``prov_q`` and run through the
column exclusion and the repair decision into the recovery state machine.
In mld_chk_lane the input ``lane_row`` enters the first stage of the running
adder (mld_acc_fadd through mld_chk_add) without a register. The worst mld_spm
path is combinational from ``dma_spm_req_addr`` to ``spm_vrd_req_ready``, so
its slack depends on the budget that the neighbours leave. Both port delays
are 500 ps here.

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

Not run
-------

The following was not run or did not finish:

* Whole-design synthesis in one run was not attempted. The blocks add up to
  about six million cells, which would not fit in the memory of the shared
  machine.
@NOTRUN@
* The layout of mld_rcv, mld_pea_col and every larger unit was not run. On
  the shared machine a 5,000-cell unit takes 25 to 90 minutes.
