Safety monitor
==============

mld_saf watches the control logic of the engine and reports to the SoC
safety controller. It runs lockstep shadow copies of the control state
machines, compares the duplicated valid of every handshake it watches,
bounds the drain of an aborted job, counts the elements of every tile at
five points of the datapath, checks the beats of every store, and drives the
two alarm pairs with a first-cause register.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mld_saf``
     - structural top, duplicated valid compare, abort drain counter
   * - ``mld_saf_shadow``
     - shadow instances and their state compare
   * - ``mld_saf_sh_issue``, ``mld_saf_sh_slot``, ``mld_saf_sh_tend``
     - re-computing shadows of the planner tile issue, checker slot sequencing and post-processor tile end
   * - ``mld_saf_drain``
     - drain bound of mld_feed, mld_vpu, mld_rcv and the planner after an abort
   * - ``mld_saf_tcnt``
     - tile element counters
   * - ``mld_saf_stq``
     - store beat queue
   * - ``mld_saf_alarm``
     - alarm pairs, first cause and sticky cause mask
   * - ``mld_saf_chk_bind.sv``
     - bound SVA checker (not synthesized)

Lockstep shadows
----------------

Each watched state machine is a module of its own. Its unit exports a tap
bundle that holds every input of that module, packed in the order of the
module's port list, and mld_saf_shadow feeds the bundle to a second instance
of the same module. The state output of each shadow is compared with the
unit's state output in every cycle, and a difference is registered and
raises the fatal alarm with the code of that machine. The unit and its
shadow share the same reset, so they start in the same state.

.. list-table::
   :header-rows: 1

   * - Code
     - Machine
     - Tap
     - State compared
   * - 0x20
     - ``mld_cmd_job`` (job sequencer, watchdog, aborts)
     - ``cmd_job_tap``
     - ``cmd_job_state``
   * - 0x21
     - ``mld_feed_seq`` (pass sequencer)
     - ``feed_seq_tap``
     - ``feed_seq_state``
   * - 0x22
     - ``mld_rcv_fsm`` (recovery decision)
     - ``rcv_fsm_tap``
     - ``rcv_state``
   * - 0x23
     - ``mld_dma_ar`` (read commands)
     - ``dma_ar_tap``
     - ``dma_rd_state[40:20]``
   * - 0x24
     - ``mld_dma_r`` (read bursts)
     - ``dma_r_tap``
     - ``dma_rd_state[19:0]``
   * - 0x25
     - ``mld_dma_aw`` (write commands)
     - ``dma_aw_tap``
     - ``dma_wr_state[28:20]``
   * - 0x26
     - ``mld_dma_w`` (write bursts)
     - ``dma_w_tap``
     - ``dma_wr_state[19:8]``
   * - 0x27
     - ``mld_dma_b`` (write responses)
     - ``dma_b_tap``
     - ``dma_wr_state[7:0]``

The drop bit of the write data channel (``dma_wr_state[8]``) is compared
only while the head of its job FIFO is valid (``dma_wr_state[9]``), because
it is read from FIFO storage that is not reset.

A shadow sees the same inputs as its unit, so it finds a fault in the state
machine's own flops and next-state logic, not a fault in the logic that
forms its inputs. The taps are packed in the unit (for example
``rcv_fsm_tap`` is ``{fsm_start, fsm_narrow, fsm_issue, fsm_done,
fsm_cancel, fsm_fatal}``), and mld_saf_shadow unpacks them in the same
order. If you change the ports of a watched module, you must change its tap
in the unit and in mld_saf_shadow together, or every top-level test will
end with a false fatal alarm.

Three machines are not modules of their own: the planner's tile issue in
mld_cmd_plan_issue, the checker's slot sequencing in mld_chk and the
post-processor's tile end in mld_vpu. For these, mld_saf holds a second
description of the next-state logic, written from the unit's RTL. The unit
exports the inputs of that logic, its state registers and the records and
counts that it issues, and the shadow forms the same records and counts from
its own registers.

.. list-table::
   :header-rows: 1

   * - Code
     - Machine
     - Tap
     - State compared
   * - 0x28
     - planner tile issue (``mld_saf_sh_issue``)
     - ``cmd_issue_tap``: plan state, tag, init, lane, wide and resident flags, M, N, B blocks, M-tile rows, width, abort and fatal, the load and enable grants, ``rcv_tile_ready``, then the record inputs (OPK, dump and check flags, A and B formats, K, first input row and row step, A, B and staging buffer bases, A block stride, staging index mask)
     - ``cmd_issue_state``: ``cmd_tile_valid``, ``it_done``, tile ID, M-tile, M and N origin, first and base group, first B buffer, input row origin and the whole issued record ``cmd_tile``
   * - 0x29
     - checker slot sequencing (``mld_saf_sh_slot``)
     - ``chk_slot_tap``: issue, issued slot, verdict, result slot, and the issued tile's A format, check and dump flags, ``MROWS``, ``KLEN`` and ``NCOLS``
     - ``chk_slot_state``: valid and slot of the derive, plan and term-count stages and of the verdict register, then per slot the FP, check and dump flags, ``MROWS``, ``KLEN``, ``NCOLS`` and the last row of the tile
   * - 0x2A
     - post-processor tile end (``mld_saf_sh_tend``)
     - ``vpu_tend_tap``: issue, issued slot, per-slot stream-done flags, the issued ``MROWS``, dump count, ``NCOLS``, lane place, staging and residual bases, and the accepted staging writes with slot, dump and row-end flags
     - ``vpu_tend_state``: per-slot active and sent flags, ``tend_valid_q``, ``tend_slot_q``, then per slot the captured counts and bases and the counts of finished rows, dump writes and accepted writes, and the record's write count ``tend_wcount_q``

The record of the planner is compared in the cycle in which
``cmd_tile_valid`` presents it, and a difference raises the alarm on the
second edge, while mld_rcv may already hold the tile. Nothing of the tile can
reach memory by then, because a tile needs its feed, array and
post-processor passes before any staging write. The post-processor shadow
decides the end of a tile from its own counts of rows and dump writes, so a
fault in those counters of mld_vpu is seen twice, once in the compared counts
and once in the tile-end record. The stream-done flag of each slot (the
window stream has ended and no identity check is outstanding) still comes
from mld_vpu. The bases of a slot are compared at their full width of
``MLD_SPA_W`` bits with zeros above the scratchpad address.

The planner shadow compares in the same cycle as the planner, so a fault is
flagged two edges after the diverging edge. To fit its next-state logic
behind the 500 ps input budget of the tap ports, the shadow decides the last
stripe of a row of tiles from the stripe end and the full tile width in
parallel. This equals the planner's ``n0 + ncols >= N`` while the column
origin stays within its stripe, which holds in every reachable state.
On commit ``80c3c83a32f3``, ``make synth-saf`` gives +248.9 ps worst slack at
2.5 ns with this form and the record and count compares, in 19,364 cells.
The worst path runs in the planner shadow from the input ``cmd_issue_tap``
into ``u_sh_issue.gfirst_q``. This path is sensitive to the mapping. The
same planner shadow had +413.1 ps on ``420f62ea2118``, where abc mapped it
differently, and the planner's form gave -4.0 ps before those compares were
added.
In the mld_saf netlist the plan and term-count stages of the checker shadow
share their flops, because they load the same values, and a difference in
either unit register is still seen. If you change the next-state logic or
the issued record of one of these units, you must change its shadow in
mld_saf too.

Every shadow instance carries ``(* keep_hierarchy *)`` and the compare and
alarm flops carry ``(* keep *)``. ``make elab`` and ``make synth`` read the
RTL with ``read_slang``, which flattens the hierarchy while it elaborates,
so the shadows lose their own module boundary in those flows. They still
keep their flops, because mld_saf is synthesized as a block of its own and
no copy of the watched machine is in the same netlist to be merged with.
Synthesis also removes the shadow outputs that no compare reads, so the
shadow of mld_cmd_job keeps its state and not its job records. A synthesis
that takes mld_top as one netlist must read the RTL with ``read_slang
--keep-hierarchy``. The shadows then stay separate modules through ``synth
-flatten`` (checked with Yosys on two instances of mld_rcv_fsm).

Duplicated valids
-----------------

The unit that drives a handshake valid also drives a duplicate from a flop
of its own, loaded from its own copy of the next-state term. mld_saf
registers the difference of each pair and raises the fatal alarm with the
code of the handshake.

.. list-table::
   :header-rows: 1

   * - Code
     - Valid
     - Driver
     - Duplicate
   * - 0x02
     - ``pea_res_valid``
     - mld_pea row valid pipeline
     - ``pea_res_valid_dup``
   * - 0x30
     - ``feed_row_valid``
     - mld_feed_row
     - ``feed_row_valid_dup``
   * - 0x31
     - ``rcv_iss_valid``
     - mld_rcv issue register
     - ``rcv_iss_valid_dup``
   * - 0x32
     - ``rcv_rel_valid``
     - mld_rcv release register
     - ``rcv_rel_valid_dup``
   * - 0x33
     - ``acc_fin_valid``
     - mld_acc output register
     - ``acc_fin_valid_dup``
   * - 0x34
     - ``acc_out_valid``
     - mld_acc output register
     - ``acc_out_valid_dup``
   * - 0x35
     - ``chk_vrd_valid``
     - mld_chk verdict register
     - ``chk_vrd_valid_dup``
   * - 0x36
     - ``vpu_tend_valid``
     - mld_vpu tile-end register
     - ``vpu_tend_valid_dup``
   * - 0x37
     - ``dma_xf_done_valid``
     - mld_dma completion register
     - ``dma_xf_done_valid_dup``
   * - 0x38
     - ``dma_st_beats_valid``
     - mld_dma completion register
     - ``dma_st_beats_valid_dup``
   * - 0x39
     - ``cmd_abort_valid``
     - mld_cmd_job
     - ``cmd_abort_valid_dup``
   * - 0x3A
     - ``dma_abort_done``
     - mld_dma abort answer register
     - ``dma_abort_done_dup``
   * - 0x3B
     - ``cmd_tile_valid``
     - mld_cmd_plan_issue
     - ``cmd_tile_valid_dup``
   * - 0x3C
     - ``feed_win_valid``
     - mld_feed_win stream register
     - ``feed_win_valid_dup``
   * - 0x3D
     - ``feed_wld_valid``
     - mld_feed_wld
     - ``feed_wld_valid_dup``
   * - 0x3E
     - ``cse_wsum_valid``
     - mld_cse weight sum register
     - ``cse_wsum_valid_dup``
   * - 0x3F
     - ``feed_poison_valid``
     - mld_feed poison merge
     - ``feed_poison_valid_dup``
   * - 0x40
     - ``cmd_sts_req_valid``
     - mld_cmd_job
     - ``cmd_sts_req_valid_dup``
   * - 0x41
     - ``cmd_dsc_req_valid``
     - mld_cmd_fetch
     - ``cmd_dsc_req_valid_dup``
   * - 0x42
     - ``vpu_wr_req_valid``
     - mld_vpu_wr staging write register
     - ``vpu_wr_req_valid_dup``
   * - 0x43
     - ``dma_sts_done_valid``
     - mld_dma_b status register
     - ``dma_sts_done_valid_dup``
   * - 0x44
     - ``dma_dsc_rsp_valid``
     - mld_dma_r descriptor beat register
     - ``dma_dsc_rsp_valid_dup``
   * - 0x45
     - ``dma_spm_req_valid``
     - mld_dma_r load writes and mld_dma_stage staging reads
     - ``dma_spm_req_valid_dup``
   * - 0x46
     - ``feed_act_req_valid``
     - mld_feed_agen array rows and mld_feed_win_gen window reads
     - ``feed_act_req_valid_dup``
   * - 0x47
     - ``feed_wgt_req_valid``
     - mld_feed_wld
     - ``feed_wgt_req_valid_dup``
   * - 0x48
     - ``vpu_rd_req_valid``
     - mld_vpu_param, mld_vpu_wgt and mld_vpu_res
     - ``vpu_rd_req_valid_dup``
   * - 0x49
     - ``feed_cse_win_valid``
     - mld_feed_win window sum tap
     - ``feed_cse_win_valid_dup``
   * - 0x4A
     - ``cmd_xf_valid``
     - mld_cmd_plan_store transfer register
     - ``cmd_xf_valid_dup``
   * - 0x4B
     - ``cmd_st_exp_valid``
     - mld_cmd_plan_store announcement register
     - ``cmd_st_exp_valid_dup``
   * - 0x4C
     - ``dma_err_valid`` (bus error reports of mld_dma_r and mld_dma_b)
     - mld_dma_r and mld_dma_b error registers
     - ``dma_err_valid_dup``
   * - 0x4D
     - ``spm_job_err_valid``
     - mld_spm scrubber report register
     - ``spm_job_err_valid_dup``
   * - 0x4E
     - ``rcv_job_err_valid``
     - mld_rcv_err report register
     - ``rcv_job_err_valid_dup``

Each new duplicate flop holds the inverted valid, resets to 1 and is
inverted again at the port. Yosys merges two flops that have the same input
and reset value even when they carry ``(* keep *)`` (checked on a two-flop
example), and the inverted copy is not merged (checked on mld_rcv). The row valid
pipeline of mld_pea is duplicated the same way, with every stage of the copy
inverted. A duplicate that is held until its handshake clears its own flop
on the ready of the handshake, not on the primary valid.

The duplicate of ``vpu_tend_valid`` is loaded from the same slot pick as the
primary, because that pick is a search over the slot table. The duplicates
of ``rcv_iss_valid`` and ``rcv_rel_valid`` are held and cleared by their own
flop and share the load condition.

A valid that is formed from several requesters gets its duplicate from a
separate OR of the requesters' duplicates, so a fault in any requester or in
the shared OR is seen. The scratchpad request valids and
``feed_cse_win_valid`` are combinational in their requesters. Each such
requester drives its duplicate from a second copy of its valid term, written
inverted and kept with ``(* keep *)``. This copy shares the flops and the
input terms of the primary, so it finds a fault on the valid net and in its
driving gate, not in the shared terms. Synthesis can still merge the two
copies while it restructures the logic. No netlist check of these copies has
been run.

``dma_err_valid`` is the OR of the read and write error reports inside
mld_dma, which become the error code of ``dma_xf_done_valid``, and mld_dma
exports it for the compare only.

Abort drain
-----------

mld_cmd keeps the job watchdog and sends ``cmd_abort_valid`` for a watchdog
expiry or a job error. The counter of mld_saf starts on that pulse and stops
on ``dma_abort_done``. If ``dma_abort_done`` has not arrived by the 4,096th
clock edge after the edge that took ``cmd_abort_valid``, the fatal alarm is
raised with code 0x03 on the next edge. A new abort restarts the counter,
because only one abort is outstanding at a time.

The tiles of the aborted job that are already in the datapath run to their
end, and mld_cmd releases the tag of the job to mld_dma only once its
planner holds no transfer or tile of it. mld_saf_drain bounds this drain for
each job tag with a count that starts in the cycle the job enters its abort
state (``cmd_job_state``). Each slot that mld_rcv holds (``rcv_slot_busy``,
``rcv_slot_tag``) is placed at the first unit that has not finished its
tile.

.. list-table::
   :header-rows: 1

   * - Code
     - Unit
     - Holds work of the tag while
   * - 0x04
     - mld_feed
     - the feed row count of the slot (``mld_saf_tcnt``) is short of its expected count
   * - 0x05
     - mld_vpu
     - the feed rows are complete and mld_vpu has taken the tile and not yet ended it (active and not sent in ``vpu_tend_state``)
   * - 0x06
     - mld_rcv
     - the feed rows are complete, mld_vpu has ended the tile and mld_rcv still holds the slot
   * - 0x07
     - planner
     - the job is in its abort state and its abort has not been sent to mld_dma

The count is never restarted by progress, so a unit that serves the other
job while it holds back a tile of the aborted one is still caught. Two
bounds apply, both counted from the abort.

.. list-table::
   :header-rows: 1

   * - Bound
     - Value
     - Reduced build
     - Full build
   * - planner
     - ``H + 4096``
     - 83,968 cycles
     - 184,320 cycles
   * - mld_feed, mld_vpu, mld_rcv
     - ``2 * H + 8192``
     - 167,936 cycles
     - 368,640 cycles

``H = (floor(KMAX/ROWS) + 5) * 2048 + 4096`` is the tag hold of mld_cmd at
the largest legal K (``KMAX`` is 256 in the reduced build and 2592 in the
full build, from the validator's rule) and a 256-row tile, which gives
79,872 and 180,224 cycles. The hold is sized for the drain of every tile in
flight, and it does not depend on which job the tiles belong to. The planner
sends the abort once it holds no tile of the job. A held tile waits for a
free slot of mld_rcv, which the drain of the tiles ahead gives within
``H``, and the abort of the other tag can take up to 4,096 more cycles. The
tiles of the job then drain within ``H`` after an answer that comes within
4,096 cycles (code 0x03), so the units get ``2 * H + 8192``.

When the planner still holds work at its bound, its wait for a slot is
blamed on the units. The alarm carries the code of a unit that holds a tile
of either job, taken in the order mld_vpu, mld_rcv, mld_feed, and the
planner's own code only when no unit holds a tile. A tile of the tag that is still held at the unit bound
raises the code of its unit in the same order. mld_vpu comes first because a
tile that waits in mld_vpu holds back the feed of later tiles. The count
ends when the tag has neither an abort state nor work, or when a new job of
the tag starts its load, because the tiles of that job carry the same tag.
A window tile reads no feed rows, so a stalled window stream is reported as
mld_vpu.

Bus writes
----------

A fault on a write valid must put nothing on the bus. mld_dma takes a
transfer only when ``cmd_xf_valid`` and ``cmd_xf_valid_dup`` are both set,
and a status write only when ``cmd_sts_req_valid`` and
``cmd_sts_req_valid_dup`` are both set. A stuck primary is then refused in
the cycles before the fatal alarm rises.

mld_dma also checks every status write against the status records of the
jobs. mld_cmd gives the record address of each job (``cmd_sts_base``) and
flags the jobs at their status step (``cmd_sts_live``). A status write whose
address is not the record of a job at its status step is never written.
While a job is at its status step, it is answered on ``dma_sts_done_valid``
with error code 0x14 (XF_WINDOW), so the job ends with that code. Otherwise
``dma_sts_req_ready`` stays low and the request waits, because mld_cmd counts
every status handshake as an announced store. A status valid and its
duplicate that are both stuck outside a status step therefore write nothing
and raise no alarm, but the pending request holds back the stores of the
running job, which then ends only by its watchdog.

Tile element counts
-------------------

The counters of a slot are cleared on the issue handshake, and the expected
counts are taken from the issued record and the job's output format. With
``P = ceil(KLEN/ROWS)`` and ``C`` check rows per pass (4 for INT8, 6 for FP,
0 without ``CHKEN``):

.. list-table::
   :header-rows: 1

   * - Tap
     - Counted when
     - Expected
   * - feed issue
     - ``feed_row_valid``, slot from ``feed_row_tag``
     - ``P * (MROWS + C)``
   * - array output
     - ``pea_res_valid``, slot from ``pea_res_tag``
     - ``P * (MROWS + C)``
   * - checker input
     - ``acc_fin_valid``, slot from ``acc_fin_tag``
     - ``MROWS + C``
   * - post-processor output
     - ``vpu_row_valid`` with ``vpu_row_slot``
     - ``MROWS``
   * - staging writes
     - ``vpu_wr_req_valid & spm_vwr_req_ready`` with ``vpu_wr_slot``
     - ``mld_vpu_writes`` (see the post-processor page)

A window tile (``OPK`` of DW or POOL) runs in mld_vpu alone. Its feed, array
and checker counts are expected to be zero, and its result leaves on the
tile-end record alone, because the checker gives it no verdict.

Idle slots between passes are not rows and must not carry a valid. Once both
``chk_vrd_valid`` and ``vpu_tend_valid`` have been seen for a slot, one
result leaves on ``saf_tcnt_valid``, ``saf_tcnt_slot`` and ``saf_tcnt_ok``.
A mismatch does not raise an alarm. mld_rcv treats it as an unlocated fault
and retries the tile.

Store beat count
----------------

mld_saf checks that every store sends exactly the W beats that mld_cmd
announced for it. mld_cmd announces each write transfer on
``cmd_st_exp_valid`` with its beat count, ID and tag when mld_dma takes it,
and it announces each status record write as one beat with ID 0x3F. Up to 8
announced transfers can be open.

Beats are attributed in two steps, so that each beat counts into its own
store however the bursts of the two tags interleave. When mld_dma issues a
write burst, the burst is given to the oldest announced entry that still
takes bursts, and the burst length is taken off that entry's beats. Each W
handshake at the memory port is then counted into the entry of the oldest
burst that has not sent its last beat, because AXI4 write data follows the
order of the write addresses. A burst ends on WLAST rather than on its AXI
length, so a lost beat leaves only its own store short. The burst queue
holds up to 8 bursts, one per write ID. The issue and the stop state are read from the DMA taps:

.. list-table::
   :header-rows: 1

   * - Signal
     - Tap field
     - Use
   * - ``wr_alloc_valid``
     - ``dma_b_tap``, alloc valid
     - a burst or a status write is issued
   * - ``wr_alloc_status``
     - ``dma_b_tap``, alloc status
     - the burst is a status write of one beat
   * - ``wr_alloc_slot``
     - ``dma_b_tap``, alloc slot
     - transfer slot of the burst
   * - ``wr_alloc_len``
     - ``dma_aw_tap``, staged record length
     - AXI length of the burst
   * - ``tag_stop``
     - ``dma_r_tap``, tag stop
     - tags that mld_dma has stopped

An entry takes bursts until its announced beats have all been issued or
until its tag stops in mld_dma. A tag stops on a read or write error, a
poisoned staging beat and an abort (including watchdog and fatal aborts).
mld_dma then cuts short or drops every transfer of that tag that has not
issued all its bursts, so the entry is closed in that cycle. An entry
announced while its tag is stopped is closed at once. Bursts that the entry
issued before the stop still send their beats, and these count into it.

A status write takes no entry at its issue, because mld_cmd announces it
only after mld_dma has taken it. Its beat is counted into the oldest status
entry, which must be announced before the beat reaches the port. Status
writes are never stopped, because mld_dma does not abort them.

An entry leaves at its report on ``dma_st_beats_valid``, which is matched
with the oldest entry of the same ID and tag. The counted beats, the
reported beats and the announced beats must all be equal. A store whose
transfer ended with SLVERR or DECERR is not compared, because its job
already ends with that error code. A status write leaves on its beat. When
mld_dma reports the drain of an abort on ``dma_abort_done``, every store
entry of the aborted tag leaves, because cut short and dropped transfers
are never reported.

.. list-table::
   :header-rows: 1

   * - Code
     - Event
   * - 0x10
     - at a report, the counted, reported and announced beats differ, or no
       entry matches (``saf_st_mismatch_valid`` with the tag)
   * - 0x11
     - a W beat with no issued burst, or a beat into an entry that is full
       or has left
   * - 0x11
     - a burst with no entry that takes bursts, or a burst from another
       transfer slot than the earlier bursts of its store
   * - 0x11
     - an announcement into a full queue, or a burst issued into a full
       burst queue

The beats are counted at the memory port and compared with the counts of
mld_cmd and mld_dma, so a DMA fault is still seen. A dropped beat or a
skipped burst leaves its store short at the report. A duplicated beat runs
past its store's announced beats, and an extra burst finds no entry that
takes bursts.

Alarms and cause register
-------------------------

Every detector gives one event bit. The fatal events are ordered first, and
when several arrive in the same cycle the lowest event index gives the first
cause. The first cause is kept until reset, and every event since reset,
first or later, sets its bit in a sticky mask.

.. list-table::
   :header-rows: 1

   * - Event index
     - Codes
     - Alarm
   * - 0
     - 0x01 (``rcv_fatal``)
     - fatal
   * - 1
     - 0x02
     - fatal
   * - 2
     - 0x03
     - fatal
   * - 3 to 13
     - 0x20 to 0x2A, in order
     - fatal
   * - 14 to 34
     - 0x30 to 0x44, in order
     - fatal
   * - 35 to 44
     - 0x45 to 0x4E, in order
     - fatal
   * - 45, 46
     - 0x4F, 0x50, not assigned
     - fatal
   * - 47 to 50
     - 0x04 to 0x07
     - fatal
   * - 51
     - 0x10
     - non-fatal
   * - 52
     - 0x11
     - non-fatal
   * - 53
     - 0x12
     - non-fatal

Each alarm is driven as a pair from two separate flops and holds until
reset. You can read the first cause and every later event from
``SAF_CAUSE`` and ``SAF_CAUSE_HI``. ``SAF_CAUSE[7:0]`` holds the first
cause (equal to ``alarm_cause``). The mask bit of event ``i`` is
``SAF_CAUSE[8+i]`` for events 0 to 23 and ``SAF_CAUSE_HI[i-24]`` for events
24 to 55. Events 45, 46, 54 and 55 are not assigned, so their bits read as 0.

Event 53 comes from the scrubber of mld_spm. When it finds a double-bit
error in a word of the half of the scratchpad whose job is not active
(``spm_scrub_alarm``), no job can take the error, and the non-fatal alarm is
raised with code 0x12. An error in the half of an active job goes to that
job as a POISON error instead.

.. list-table::
   :header-rows: 1

   * - Output to mld_cmd
     - Behaviour
   * - ``saf_fatal``
     - level, equal to ``alarm_fatal``
   * - ``saf_nonfatal``
     - one pulse per cycle with a non-fatal event
   * - ``saf_cause[31:0]``
     - the ``SAF_CAUSE`` register value
   * - ``saf_cause_hi[31:0]``
     - the ``SAF_CAUSE_HI`` register value

Not yet built
-------------

The checker shadow does not compare the column roles, the error bound or the
term count of a slot, and the post-processor shadow does not compare the
output format, clip bounds, flags and failing lane of a slot. The drain
count of a tag ends when a new job of that tag starts its load, so a tile
that is still held at that point is not reported.

Verification
------------

``make test-saf_unit`` runs dv/rcv/mld_saf_tb.sv with the bound checker
mld_saf_chk. The testbench drives every tap with random bits and feeds each
shadow's own state back as the unit state, so a shadow diverges only when the
testbench flips a bit of that state. This checks the compare and the alarm
path, not the shadow's copy of the next-state logic. That copy is checked by
the top-level tests, where any difference from the unit ends the job with a
false fatal alarm. For the store cases the testbench lays a DMA model over
the write burst issue and tag stop fields of the random taps, and it sends
the W beats of each issued burst in issue order with random WREADY.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - three clean tiles (INT8 and BF16, with and without check rows)
     - count ok
   * - one element dropped at each of the five taps
     - count not ok
   * - two clean depthwise and pooling tiles, then a dropped row and a dropped write
     - count ok, then not ok
   * - two clean stores, then one short by a beat
     - one mismatch, non-fatal alarm, cause 0x10
   * - write error after 64 of 128 beats of a tag 0 store, its second store never started, two
       tag 1 stores sent while tag 0 drains, with a tag 1 beat on the edge after ``dma_abort_done``
     - no event
   * - tag 0 stopped before its two announced stores start, a tag 1 store sent meanwhile
     - no event
   * - eight stores of the next tag 0 job after the drain, filling every entry
     - no event
   * - watchdog abort of tag 1 after the first burst of a 40-beat store, a tag 0 store sent meanwhile
     - no event
   * - store announced while its tag is stopped, a status write of that tag, then a new store
     - no event
   * - status write of a running job issued before its announcement, then a store
     - no event
   * - tag 0 stopped with two of its bursts still sending, a tag 1 burst issued after the stop
     - no event
   * - tag 0 halted, tag 1 reports one beat more than it sent
     - one mismatch for tag 1, cause 0x10
   * - a store with one of its two bursts never issued, reported in full
     - one mismatch, cause 0x10
   * - a burst with a W beat dropped but reported as sent
     - one mismatch, cause 0x10
   * - a burst with a W beat duplicated
     - cause 0x11
   * - a burst past the announced beats, a burst from another transfer slot
     - cause 0x11
   * - row valid and its duplicate disagree once
     - fatal alarm, first cause 0x10 kept, both mask bits set
   * - ``rcv_fatal`` after reset
     - fatal alarm, cause 0x01
   * - one state bit of each shadowed machine flipped for one cycle
     - fatal alarm, cause 0x20 to 0x2A, its mask bit and no other
   * - each duplicated valid inverted for one cycle
     - fatal alarm, cause 0x30 to 0x4E, its mask bit and no other
   * - tile-end duplicate, then a recovery shadow flip and a stray W beat
     - cause 0x36 kept, mask bits of the later events set, non-fatal alarm
   * - ``spm_scrub_alarm`` for one cycle
     - non-fatal alarm, cause 0x12, its mask bit and no other
   * - abort drained on the 4,096th edge
     - no alarm
   * - abort never drained
     - fatal alarm 4,097 edges after the abort, cause 0x03

The checker asserts that both pairs stay complementary, that alarms, the
first cause and the mask bits hold, that every event raises its alarm on
the next edge, that the drain counter stays within its bound, and that the
store queue never overflows. For the store beat queue it asserts that only a
valid entry with beats left takes bursts, that no entry takes bursts on the
edge after its tag stops, and that the burst queue stays within its depth.

``make test-top_saf_force`` runs the reduced engine. For each case it starts
a 64 x 16 x 64 INT8 job, waits for its loads, forces one fault, checks
``alarm_fatal``, ``alarm_cause``, the mask bit in ``SAF_CAUSE`` or
``SAF_CAUSE_HI`` and ``STATUS.fatal``, and resets the engine before the next
case. A stuck valid is forced to 1 on the primary flop until the alarm
rises:

* ``feed_row_valid`` in mld_feed_row, ``feed_win_valid`` in mld_feed_win,
  ``feed_wld_valid`` in mld_feed_wld and ``feed_poison_valid`` in mld_feed
* ``iss_valid_q`` and ``rel_valid_q`` in mld_rcv
* ``fin_valid_q`` and ``out_valid_q`` in mld_acc, ``row_valid_q`` in mld_pea
  and ``cse_wsum_valid`` in mld_cse
* ``vrd_valid_q`` in mld_chk, ``tend_valid_q`` in mld_vpu and ``wr_valid_q``
  in mld_vpu_wr
* ``done_valid_q``, ``beats_valid_q`` and ``abort_done_q`` in mld_dma,
  ``sts_valid_q`` in mld_dma_b and ``dsc_valid_q`` in mld_dma_r
* ``cmd_abort_valid`` in mld_cmd_job, ``cmd_dsc_req_valid`` in
  mld_cmd_fetch and ``cmd_tile_valid`` in mld_cmd_plan_issue
* the requester valids ``spm_req_valid`` of mld_dma_r and ``req_valid`` of
  mld_feed_agen, ``feed_wgt_req_valid`` in mld_feed_wld, ``vpu_rd_req_valid``
  in mld_vpu_param and ``feed_cse_win_valid`` in mld_feed_win
* ``cmd_xf_valid`` and ``cmd_st_exp_valid`` in mld_cmd_plan_store
* ``err_valid_q`` in mld_dma_r, ``job_err_valid_q`` in mld_spm and
  ``err_valid_q`` in mld_rcv_err

For the stuck valids from case 33 on, the test waits 200 more cycles and
then checks that no byte of the job's output was written and that no byte
went outside the jobs' regions or differed from its final value. The status
record of the job is left out of the value check, because the job can end
with code FATAL.

The duplicate of ``cmd_sts_req_valid`` is held at valid instead. The stuck
primary is forced by ``make test-top_saf_bus``, which also checks that it
writes nothing. The tile, verdict and tile-end valids are also state of the
planner, checker and post-processor shadows. Those shadows flag the stuck
flop in the same cycle and win the first cause by their lower event index,
so the three cases expect codes 0x28, 0x29 and 0x2A and check the mask bit
of the duplicate.

A divergence flips, for one edge, a register that is part of the compared
state: ``sts_wait`` in mld_cmd_job, ``buf_q`` in mld_feed_seq, ``state_q``
in mld_rcv_fsm, ``free_q`` in mld_dma_ar, ``failed_q`` in mld_dma_r,
``sts_busy_q`` in mld_dma_aw, ``beat_q`` in mld_dma_w, ``pending_q`` in
mld_dma_b, ``it_id`` in mld_cmd_plan_issue, ``vrd_slot_q`` in mld_chk and
``sl_sent_q`` in mld_vpu. A clean job runs after the last case.

``make test-top_saf_bus`` forces, on a running job, first
``cmd_sts_req_valid`` in mld_cmd_job, then ``cmd_xf_valid`` in
mld_cmd_plan_store right after a store was taken. Each run must raise the
fatal alarm with code 0x40 or 0x4A and its mask bit, and no byte may be
written outside the jobs' regions or differ from its final value in the 300
cycles that follow. A third run holds ``cmd_sts_req_valid`` and its
duplicate together for 300 cycles while the job runs. No byte may leave the
engine and no alarm may rise. A clean job runs after the last run.

``make test-top_saf_drain`` stalls one unit and runs a job with a short
watchdog, once per unit. The stalls hold ``spm_act_req_ready`` low, hold
``spm_vwr_req_ready`` low, hold ``saf_tcnt_valid`` low (so mld_rcv never
decides the tile), and hold ``plan_tile_hold`` of mld_cmd high. The job must
be aborted and the fatal alarm must rise with code 0x04, 0x05, 0x06 or 0x07
and its mask bit, no later than its bound after the abort. A clean job runs
after the last case.

``make test-top_saf_drain_busy`` holds the stream-done flag of slot 0 in
mld_vpu low, so the one tile of a first job (8 x 8 x 8, watchdog 2,000
cycles) never ends, and runs a 256 x 512 x 256 INT8 job behind it. The first
job must be aborted, and the fatal alarm must rise with code 0x05 and mask
bit 48 between the unit bound and 16 cycles after it, counted from the
abort. The long job must still be running at the alarm, with at least eight
tile ends since the abort and one in the last 20,000 cycles.

``make test-top_saf_fields`` starts a 64 x 16 x 64 INT8 job for each case,
waits for its loads and forces one issued field on the unit while the
shadow keeps the right value: bit 5 of the A base in the planner's record
(``cmd_tile``, forced once it is presented), the row count of checker slot
0 (``tile_mrows_q``, forced after a derive step), the staging base of
post-processor slot 0 (``sl_sbase_q``) and the write count of the tile-end
record (``tend_wcount_q``). Each case must raise the fatal alarm within 200
cycles with code 0x28, 0x29 or 0x2A and the shadow's mask bit, set
``STATUS.fatal``, and write no byte of the job's output and none outside
the jobs' regions in the 300 cycles that follow. A clean job runs after the
last case.

``make test-top_saf_scrub`` runs a clean job, flips two bits of one code
word in the upper half of the reduced scratchpad (bank 5, row 200, lane 2)
while no job is active, and waits for the scrubber. The non-fatal alarm must
rise with code 0x12, ``SAF_CAUSE_HI`` must hold bit 29 alone, and the fatal
alarm must stay low. The word is then repaired and a second job must run
without a fatal alarm. The forces
name internal paths of the design, so a change of instance or register
names must be followed in dv/top/mld_top_saf_force.sv.

``make gate-level`` synthesizes mld_saf at full size if its netlist is
missing, and runs the netlist in Icarus with the ASAP7 cell models. The
state inputs of the netlist are driven by RTL copies of the watched
machines and shadows on the same taps. Every input is held at X for four
cycles in reset and then at 0, every control output must be known from then
on, no alarm may rise at idle, and an inverted ``cmd_tile_valid_dup`` must
raise the fatal alarm with code 0x3B and its ``SAF_CAUSE_HI`` bit.
