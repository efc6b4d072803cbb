Safety monitor
==============

mld_saf counts the elements of every tile at five points of the datapath,
checks the beats of every store, compares the duplicated row valid of the
array and drives the two alarm pairs to the SoC safety controller.

Tile element counts
-------------------

The counters of a slot are cleared on the issue handshake, and the expected
counts are taken from the issued record and the job's output format. With
``P = ceil(KLEN/ROWS)`` and ``C`` check rows per pass (3 for INT8, 5 for FP,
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

Idle slots between passes are not rows and must not carry a valid. Once both
``chk_vrd_valid`` and ``vpu_tend_valid`` have been seen for a slot, one
result leaves on ``saf_tcnt_valid``, ``saf_tcnt_slot`` and ``saf_tcnt_ok``.
A mismatch does not raise an alarm. mld_rcv treats it as an unlocated fault
and retries the tile.

Store beat count
----------------

mld_cmd announces each write transfer on ``cmd_st_exp_valid`` with its beat
count, ID and tag, in the order in which mld_dma will send its W beats. Up to
8 transfers can be announced and not yet finished. Every W handshake at the
memory port is counted into the oldest announced transfer that still lacks
beats. When ``dma_st_beats_valid`` reports a transfer, the oldest open entry
with that ID and tag is compared. If the counted beats, the reported beats
and the announced beats are not all equal, or no entry matches, a
``saf_st_mismatch_valid`` pulse carries the tag, and the non-fatal alarm is
raised. A W beat with no open entry also raises the non-fatal alarm.

Status record writes go through the same W channel, so mld_cmd must announce
them too (one beat each) and mld_dma must report them on
``dma_st_beats_valid``.

Alarms
------

Each alarm is driven as a pair from two separate flops. An alarm is raised
when the first signal is 1 and the second is 0, and it holds until reset.
``alarm_cause`` keeps the cause of the first alarm after reset. When causes
arrive together, the fatal one is kept.

.. list-table::
   :header-rows: 1

   * - Code
     - Alarm
     - Cause
   * - 0x00
     - none
     - no alarm since reset
   * - 0x01
     - fatal
     - ``rcv_fatal``
   * - 0x02
     - fatal
     - ``pea_res_valid`` differs from ``pea_res_valid_dup``
   * - 0x03
     - fatal
     - shadow state machine mismatch (reserved)
   * - 0x10
     - non-fatal
     - store beat count mismatch
   * - 0x11
     - non-fatal
     - W beat with no announced store, or an announcement with a full queue
   * - 0x12
     - non-fatal
     - job watchdog (reserved)

.. list-table::
   :header-rows: 1

   * - Output to mld_cmd
     - Behaviour
   * - ``saf_fatal``
     - level, equal to ``alarm_fatal``
   * - ``saf_nonfatal``
     - one pulse per non-fatal event
   * - ``saf_cause``
     - equal to ``alarm_cause``

Not yet built
-------------

The lockstep shadows of the control state machines and the job watchdog are
not built. mld_rcv_fsm and the sequencer modules of the other units are
separate modules with a state output, so a shadow is one more instance fed
from the same inputs. Codes 0x03 and 0x12 are reserved for them.

Verification
------------

``make test-saf_unit`` runs dv/rcv/mld_saf_tb.sv with the bound checker
mld_saf_chk.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - three clean tiles (INT8 and BF16, with and without check rows)
     - count ok
   * - one element dropped at each of the five taps
     - count not ok
   * - two clean stores, then one short by a beat
     - one mismatch, non-fatal alarm, cause 0x10
   * - row valid and its duplicate disagree once
     - fatal alarm, first cause kept
   * - ``rcv_fatal`` after reset
     - fatal alarm, cause 0x01

The checker asserts that both pairs stay complementary, that alarms and the
first cause hold, and that the store queue never overflows.
