Unit interfaces
===============

This page fixes the signals that pass between the units of mld_top. The
constants and record layouts named here are in ``rtl/include/mld_defs.vh``.
Every output of a unit carries the unit prefix (``feed_``, ``pea_`` and so
on). A handshake is a ``valid``/``ready`` pair and transfers when both are
high at a rising edge. A stream without ``ready`` must be accepted in the
cycle it is valid.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Reduced size
     - Meaning
   * - ``ROWS``
     - 32
     - 8
     - array rows (k per pass)
   * - ``DCOLS``
     - 32
     - 8
     - logical data columns
   * - ``PCOLS``
     - 35
     - 11
     - physical columns, ``DCOLS + 3``
   * - ``SPM_KIB``
     - 512
     - 64
     - scratchpad size
   * - ``AW``
     - 40
     - 40
     - AXI address width

A pass is ``ROWS`` deep in k. Logical columns ``0 .. DCOLS-1`` are data,
``DCOLS`` is the checksum column and ``DCOLS+1`` the magnitude column.
Physical columns ``0 .. DCOLS-2`` are narrow. Physical columns
``DCOLS-1 .. DCOLS+2`` are wide, so that any two faults among the wide
columns still leave two wide columns for the checksum and magnitude roles.

Internal operand formats
------------------------

mld_feed unpacks every storage format into the narrow operand
(``MLD_OP_W`` bits). A finite FP value is ``(-1)^sign * sig * 2^(exp-160)``
with ``sig`` an unsigned 8-bit integer. An FP8 or BF16 normal value has the
hidden bit in ``sig[7]``. A BF16 subnormal keeps ``sig[7]`` clear. The
``inf`` and ``nan`` flags override the value. An INT8 operand keeps its
two's complement byte in ``sig`` with every other field zero. ``skip`` marks
a masked element, which adds no term at all (it is not multiplied by zero).

The wide weight (``MLD_WOP_W`` bits) carries the checksum and magnitude
weights. A finite FP value is ``(-1)^sign * sig * 2^(exp-176)`` with a
24-bit ``sig``, so a narrow FP operand widens by shifting ``sig`` left by
16 with the same ``exp``. In INT mode ``sig`` holds a signed 16-bit value,
sign-extended, and a narrow INT8 weight widens by sign extension.

Tile command and tile map
-------------------------

mld_cmd's planner sends tile commands (``MLD_TC_*`` record) to mld_rcv.
mld_rcv allocates a slot (``0 .. MLD_SLOTS-1``), adds the attempt number
and the tile map, and issues the tile to mld_feed. mld_acc, mld_chk,
mld_vpu and mld_saf capture the record and map into their slot tables on
the same handshake, so the issue handshake is the single point where a
tile enters the datapath.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``TAG``
     - job tag (0 or 1)
   * - ``ID``
     - tile number within the job, in planner order
   * - ``FMTA``, ``FMTB``
     - operand formats of A and B
   * - ``CHKEN``
     - check rows enabled
   * - ``DUMP``
     - checksum dump requested
   * - ``LASTT``
     - last tile of the job
   * - ``MROWS``
     - valid rows ``M_t``, 1 to 256
   * - ``KLEN``
     - valid depth K
   * - ``NCOLS``
     - valid logical data columns in the stripe, 1 to ``DCOLS``
   * - ``ABASE``, ``ASTR``
     - scratchpad address of A slice 0 row 0, and the byte distance between slices
   * - ``BBASE``, ``BBASE2``, ``BOFF``
     - scratchpad address of the B stripe's block (row 0), the second block for a stripe that starts at column ``BOFF`` of the first
   * - ``SBASE``
     - staging buffer address
   * - ``ABUF``, ``BBUF``
     - load buffer indices, for the per-slice ready counts
   * - ``N0``, ``M0``
     - first output column and row of the tile in C
   * - ``ATT``
     - attempt, 0 for the first run

The tile map travels beside the record as three buses:

.. list-table::
   :header-rows: 1

   * - Bus
     - Width
     - Meaning
   * - ``role``
     - ``PCOLS*MLD_ROLE_W``
     - role of each physical column (off, data, checksum, magnitude, mirror, witness)
   * - ``sel``
     - ``PCOLS*MLD_SEL_W``
     - weight-side remap select of each physical column; the logical column is physical ``p``, ``p-1``, ``p-2`` or ``p+1``
   * - ``lane``
     - ``DCOLS*MLD_SEL_W``
     - output remap of each logical data lane; the physical source is ``l``, ``l+1``, ``l+2``

A physical column whose logical column is the magnitude column (role
magnitude, mirror, or a witness of it) multiplies ``|a|``.

Issue and per-slice readiness
-----------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``cmd_tile_valid``, ``rcv_tile_ready``, ``cmd_tile[MLD_TC_W]``
     - mld_cmd to mld_rcv
     - planned tile
   * - ``rcv_iss_valid``, ``feed_iss_ready``
     - mld_rcv to mld_feed
     - issue handshake
   * - ``rcv_iss_slot``, ``rcv_iss_tile``, ``rcv_iss_role``, ``rcv_iss_sel``, ``rcv_iss_lane``
     - mld_rcv to mld_feed, mld_acc, mld_chk, mld_vpu, mld_saf
     - issued tile
   * - ``cmd_a_slices[4*8]``
     - mld_cmd to mld_feed
     - K-slices loaded into A buffer ``{tag, ABUF}``
   * - ``cmd_b_slices[8*8]``
     - mld_cmd to mld_feed
     - K-slices loaded into B buffer ``{tag, BBUF}``

mld_feed starts pass ``s`` of a tile only when both counts of its buffers
exceed ``s``.

Array streams
-------------

mld_feed drives the array at row-0 timing with ``feed_row_valid`` and
``feed_row_tag[MLD_RT_W]``. The activation bus ``feed_act[ROWS*MLD_ACT_W]``
is already skewed, so lane ``k`` carries the element of a row ``L*k`` cycles
after the row's tag. Each lane carries its own buffer select and magnitude
row flag. The row tag gives the slot, the row kind (data, digit 0 to 2,
magnitude, weight check), the accumulator row, and whether the pass is the
tile's first and last, and INT mode. Check rows follow the data rows of
their pass at accumulator rows ``MROWS``, ``MROWS+1`` and so on. A pass with
an odd number of rows is followed by one idle slot, so the accumulator's
two banks stay in step.

Weights are loaded through ``feed_wld_valid``, ``feed_wld_k``,
``feed_wld_buf``, ``feed_wld_int``, ``feed_wld_narrow[DCOLS*MLD_OP_W]``,
``feed_wld_wide[2*MLD_WOP_W]`` (logical columns ``DCOLS`` and ``DCOLS+1``)
and ``feed_wld_sel[PCOLS*MLD_SEL_W]``, one weight row per cycle. mld_pea
selects each physical column's weight through its remap multiplexer and
sends it down the column's load pipeline at ``L`` cycles per row. mld_feed
inserts a pass's rows only after the last row of the pass two earlier on
that buffer, check rows included, has entered row 0, and issues the pass's first data row no
earlier than ``ROWS`` cycles after its first weight row.

mld_pea returns ``pea_res_valid``, ``pea_res_valid_dup`` (for mld_saf),
``pea_res_tag`` and ``pea_res_data[PCOLS*32]`` a fixed ``pea_latency``
after the row entered.

Accumulator and checker
-----------------------

mld_acc forwards the finished rows of a tile's last pass to mld_chk as
``acc_fin_valid``, ``acc_fin_tag``, ``acc_fin_data[PCOLS*32]`` and
``acc_fin_dbe[PCOLS]`` (double-bit error per lane), and the data rows
through the output remap to mld_vpu as ``acc_out_valid``, ``acc_out_tag``
and ``acc_out_data[DCOLS*32]``. ``acc_ecc_corr`` counts the corrected
lane words of a cycle, and ``acc_ecc_corr_tag`` gives their job tag.

mld_cse sends mld_chk the per-tile weight sums on ``cse_wsum_valid``,
``cse_wsum_slot``, ``cse_wsum[(DCOLS+2)*32]``, ``cse_wabs[(DCOLS+2)*32]``
and ``cse_nonfinite`` (a NaN or infinity was seen among the tile's valid
operands), before the tile's first check row leaves mld_acc.

mld_chk sends the verdict on ``chk_vrd_valid`` with ``chk_vrd_slot``,
``chk_vrd_class``, ``chk_vrd_role_fail[PCOLS]``, ``chk_vrd_obs_fail[PCOLS]``,
``chk_vrd_obs_eval[PCOLS]``, ``chk_vrd_first_row[9]`` and
``chk_vrd_exc_count[16]``, and ``chk_kappa`` and ``chk_nterm`` for the
registers. The checksum dump leaves on ``chk_dump_valid``,
``chk_dump_slot``, ``chk_dump_index`` and ``chk_dump_data[32]`` to mld_vpu,
which writes it into staging after the tile's rows. ``chk_dump_busy`` tells
mld_rcv that a dumped tile is between its issue and the end of its dump.

Post-processor and release
--------------------------

mld_vpu returns one credit per freed input row on ``vpu_credit``. mld_feed
holds a last-pass row until it has a credit. At each tile end mld_vpu sends
``vpu_tend_valid``, ``vpu_tend_slot``, ``vpu_tend_lane_ok``,
``vpu_tend_wcount[16]``, ``vpu_tend_wacc`` and ``vpu_tend_poison``.

mld_rcv releases a tile on ``rcv_rel_valid``/``cmd_rel_ready`` with
``rcv_rel_tag``, ``rcv_rel_id`` and ``rcv_rel_class``. mld_cmd then issues
the store. ``rcv_fatal`` is level and stays high until reset. A poisoned
operand or parameter read ends the job through ``rcv_job_err_valid``,
``rcv_job_err_tag`` and ``rcv_job_err_code``. The committed fault map is
``rcv_fmap[PCOLS]``. mld_cmd writes it with ``cmd_fmap_we`` and
``cmd_fmap_wdata``.

Scratchpad clients
------------------

.. list-table::
   :header-rows: 1

   * - Client
     - Width
     - Requests
     - Responses
   * - mld_dma
     - 256
     - ``dma_spm_req_valid``, ``spm_dma_req_ready``, ``dma_spm_req_write``, ``dma_spm_req_addr``, ``dma_spm_req_wdata``, ``dma_spm_req_wmask[8]``
     - ``spm_dma_rsp_valid``, ``spm_dma_rsp_data``, ``spm_dma_rsp_poison[8]``
   * - mld_feed activations
     - 512
     - ``feed_act_req_valid``, ``spm_act_req_ready``, ``feed_act_req_addr``
     - ``spm_act_rsp_valid``, ``spm_act_rsp_data``, ``spm_act_rsp_poison[16]``
   * - mld_feed weights
     - 512
     - ``feed_wgt_req_valid``, ``spm_wgt_req_ready``, ``feed_wgt_req_addr``
     - ``spm_wgt_rsp_valid``, ``spm_wgt_rsp_data``, ``spm_wgt_rsp_poison[16]``
   * - mld_vpu read
     - 512
     - ``vpu_rd_req_valid``, ``spm_vrd_req_ready``, ``vpu_rd_req_addr``
     - ``spm_vrd_rsp_valid``, ``spm_vrd_rsp_data``, ``spm_vrd_rsp_poison[16]``
   * - mld_vpu write
     - 512
     - ``vpu_wr_req_valid``, ``spm_vwr_req_ready``, ``vpu_wr_req_addr``, ``vpu_wr_req_wdata``, ``vpu_wr_req_wmask[16]``
     - none

Addresses are byte addresses aligned to the port width. A mask bit enables
one 32-bit lane. Read responses return in request order with no
backpressure, so a client keeps room for every read it has outstanding. A
write accepted before a read on any port is visible to that read.
``spm_ecc_corr`` pulses per corrected lane, and ``spm_scrub_dbe_valid``
with ``spm_scrub_dbe_addr`` reports a double-bit error that the scrubber
found.

DMA
---

mld_cmd sends transfers (``MLD_XF_*`` record) on ``cmd_xf_valid``,
``dma_xf_ready`` and ``cmd_xf``. A transfer is ``CNT2`` groups of ``CNT1``
sets of ``CNT0`` contiguous runs of ``RUN`` bytes, with byte strides
``STR0``, ``STR1`` and ``STR2`` on each side. ``DIR`` 0 loads memory into
the scratchpad and 1 stores. Completion is reported on ``dma_xf_done_valid``
with ``dma_xf_done_id``, ``dma_xf_done_tag``, ``dma_xf_done_dir``,
``dma_xf_done_err[8]`` and ``dma_xf_done_addr[AW]``. The job windows are
``cmd_win_base[2*AW]`` and ``cmd_win_limit[2*AW]``. ``cmd_abort_valid``
with ``cmd_abort_tag`` drops a job's queued transfers and drains its
outstanding ones, and ``dma_abort_done`` answers.

Descriptor fetches use ``cmd_dsc_req_valid``, ``dma_dsc_req_ready``,
``cmd_dsc_req_addr`` and return four beats on ``dma_dsc_rsp_valid``,
``dma_dsc_rsp_data[256]``, ``dma_dsc_rsp_last`` and ``dma_dsc_rsp_err[8]``.
Status records use ``cmd_sts_req_valid``, ``dma_sts_req_ready``,
``cmd_sts_req_addr``, ``cmd_sts_req_data[256]`` and
``cmd_sts_req_strb[32]``, answered by ``dma_sts_done_valid`` and
``dma_sts_done_err[8]``. The store beat count of each store leaves on
``dma_st_beats_valid`` and ``dma_st_beats[16]`` for mld_saf.

A store's run covers whole staging rows. ``STRB`` is a byte strobe pattern
of 128 bytes, applied from the run's first byte, again every 128 bytes of a
longer run, and again from the first byte of every row that mld_dma merges
into a longer run, so a tile that
covers only some columns of a 32-element block row writes just those bytes. Loads ignore
it.

Staging and parameters
----------------------

The staging image of a tile holds ``MROWS`` rows of one 32-element block row
each (``32 * obytes`` bytes, with ``obytes`` 1, 2 or 4 by output format). The
tile's columns sit at their block position ``(N0 mod 32) + j``. A tile that
spans two blocks (a narrowed tile) has a second image right after the first.
mld_cmd sends each job's post-processor configuration (``MLD_VC*`` record)
on ``cmd_vcfg[2*MLD_VCFG_W]``, indexed by job tag. ``PBASE`` is the
scratchpad address of the job's whole parameter block, so the parameters of
column ``n`` are at ``PBASE + (n >> 5) * 384 + v * 128 + (n mod 32) * 4`` for
vector ``v`` (bias, multiplier or scale, shift). ``DBASE`` is the scratchpad
address of the job's dump area.

Window tiles
------------

Convolution, depthwise convolution and pooling (doc/conv.rst) use the same
tile command with the fields below. ``OPK`` selects the kind: GEMM and
convolution tiles run on the array and are judged by mld_chk, depthwise and
pooling tiles (window tiles) run in the mld_vpu lanes only. mld_chk and
mld_acc take no rows for a window tile, and mld_rcv releases it on its
tile-end record alone.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``OPK``
     - ``MLD_OPK_GEMM``, ``MLD_OPK_CONV``, ``MLD_OPK_DW`` or ``MLD_OPK_POOL``
   * - ``IY0``
     - first input row of the tile's windows, ``oy0*SH - PT``, signed
   * - ``IYLO``
     - first input row held in the tile's band, ``max(0, IY0)``
   * - ``MROWS``
     - ``R * OW`` output pixels, whole output rows
   * - ``ABASE``, ``ASTR``
     - band of channel group 0 and the byte distance between channel groups of the band; pixel ``(iy, ix)`` of group ``g`` is at ``ABASE + g*ASTR + ((iy - IYLO)*W + ix) * 32 * esize(A)``
   * - ``BBASE``
     - convolution: the B block as for GEMM; depthwise: the ``KH*KW`` weight rows of the channel group, 32 elements each
   * - ``N0``, ``NCOLS``
     - first output channel and the channels of the tile; a window tile covers channels ``N0`` to ``N0 + NCOLS - 1`` of one channel group, in lanes ``0`` to ``NCOLS - 1``

mld_cmd sends each job's window geometry (``MLD_CC*`` record) on
``cmd_ccfg[2*MLD_CCFG_W]``, indexed by job tag, to mld_feed and mld_vpu:
the kind, the average flag, ``H``, ``W``, ``OW``, ``KH``, ``KW``, ``SH``,
``SW``, ``DH``, ``DW``, ``PL``, the number of channel groups ``CG`` and the
valid channels ``CLAST`` (1 to 32) of the last group. For a window job
``cmd_a_slices`` counts the channel groups of the tile's band that have
arrived, in group order. A convolution pass that reads channel group ``g``
starts when that count exceeds ``g``, a window tile when it is at least one.

mld_feed streams a window tile to mld_vpu on a valid/ready handshake:

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``feed_win_valid``, ``vpu_win_ready``
     - handshake
   * - ``feed_win_slot[MLD_SLOT_W]``
     - tile slot
   * - ``feed_win_kind[MLD_WK_W]``
     - data pixel, window-sum pixel, absolute-sum pixel or ones pixel
   * - ``feed_win_tap[MLD_WTAP_W]``
     - tap ``t = kh*KW + kw``
   * - ``feed_win_plast``
     - last tap of the pixel
   * - ``feed_win_rlast``
     - last tap of the output row's last pixel, check pixels included
   * - ``feed_win_tlast``
     - last transfer of the tile
   * - ``feed_win_data[DCOLS*MLD_WOP_W]``
     - one wide operand per lane; a masked tap or channel has the skip bit set
   * - ``feed_win_par[DCOLS]``
     - even parity of each lane's operand, formed before the stream register

An output row is sent as its ``OW`` data pixels, each as ``KH*KW`` taps in
ascending ``t``, then, for depthwise convolution with check rows enabled,
the window-sum pixel, for FP the absolute-sum pixel, and the ones pixel. An
INT8 window sum fits the 16-bit signed integer of the wide operand. Pooling
has no check pixels. mld_vpu reads the depthwise weights of the tile from
``BBASE`` through its read port when the tile is issued.

The residual flag and the offset of the residual image inside the staging
buffer are in ``cmd_vcfg`` (``MLD_VC_RES``, ``MLD_VC_ROFS``). mld_cmd loads
the tile's residual rows to ``SBASE + ROFS`` in the staging image layout
before it plans the tile, and mld_vpu reads row ``r`` from
``SBASE + ROFS + r * 32 * obytes`` (the second image follows at
``MROWS * 32 * obytes``).

Module headers
--------------

Unit modules use non-ANSI port lists, so that the port widths can use the
constants of the include files, which are included at the top of the module
body. Every unit module takes only the parameters it needs from ``ROWS``,
``DCOLS``, ``SPM_KIB``, ``AW`` and ``L``.
