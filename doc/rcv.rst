Recovery unit
=============

mld_rcv sits between the planner in mld_cmd and the datapath. It gives every
planned tile a slot and a tile map, issues it to mld_feed, collects the
results of each run and then releases the tile, runs it again or stops the
engine. It also owns the committed fault map. The recovery state machine is a
separate module (mld_rcv_fsm) so that mld_saf can run a shadow copy of it.

Slots and issue
---------------

The slot table has ``MLD_SLOTS`` (4) entries, and the slot index travels with
the tile through the datapath. A slot is taken when a tile is loaded into the
issue register and is freed when the tile is released, dropped or ends in a
fatal error. While every slot is busy, ``rcv_tile_ready`` stays low.

A slot that waits for another run is issued before any new tile. The issue
register holds ``rcv_iss_*`` until ``feed_iss_ready``. The issued record is
the planner's record with ``ATT`` set to the run number (0, 1 or 2) and, on a
narrowed map, ``NCOLS`` reduced to ``DCOLS-1``.

A GEMM or convolution tile with ``DUMP`` and ``CHKEN`` set is not loaded into
the issue register while ``chk_dump_busy`` is high or the register holds
another such tile, because mld_chk reads out one dump at a time. Tiles are
issued in order, so the tiles behind a held one wait as well, and a dumped
job runs one tile at a time from issue to the end of its dump. Tail runs
carry no dump and are not held.

.. list-table::
   :header-rows: 1

   * - Slot state
     - Meaning
   * - free
     - no tile
   * - run
     - issued, waiting for the verdict, the tile-end record and the count result
   * - retry
     - waiting to be issued again (a retry or a tail run)
   * - release
     - waiting for the release register
   * - show
     - presented on ``rcv_rel_valid``
   * - drain
     - a failed run whose retry has moved to another slot, waiting for its tile-end record and count result

Tile map
--------

The map is computed from the excluded columns, which are the committed
faults plus any columns under diagnosis by a witness retry. A three-stage
pipeline forms it, and nothing is issued until the map matches the current
exclusions. The enabled
logical columns are data ``0 .. DCOLS-1``, checksum ``DCOLS`` and magnitude
``DCOLS+1``. With two excluded columns, logical column ``DCOLS-1`` is dropped.
The enabled logical columns are dealt out in order to the healthy physical
columns in order.

.. list-table::
   :header-rows: 1

   * - Excluded columns
     - Data width
     - Spare (``DCOLS+2``)
   * - none
     - ``DCOLS``
     - mirror of the magnitude column, select ``p-1``
   * - one
     - ``DCOLS``
     - takes the one-place shift
   * - two
     - ``DCOLS-1``
     - takes the two-place shift
   * - three or more
     - fatal
     - 

``rcv_iss_sel`` gives each physical column ``p`` the logical column it
computes, and ``rcv_iss_lane`` gives each logical data lane ``l`` its
physical source. Excluded columns get role off and select 0.

.. list-table::
   :header-rows: 1

   * - Code
     - ``rcv_iss_sel`` (logical column)
     - ``rcv_iss_lane`` (physical source)
   * - 0
     - ``p``
     - ``l``
   * - 1
     - ``p-1``
     - ``l+1``
   * - 2
     - ``p-2``
     - ``l+2``
   * - 3
     - ``p+1``
     - not used

Select 3 appears only on physical ``DCOLS-1`` and ``DCOLS`` when both
excluded columns lie above them. For example, with faults at ``DCOLS`` and
``DCOLS+2`` the checksum runs on ``DCOLS-1`` with select 3 and the magnitude
on ``DCOLS+1`` with select 0.

Window tiles (``OPK`` is ``MLD_OPK_DW`` or ``MLD_OPK_POOL``) run in the
mld_vpu lanes and never use the array, so they are issued with their full
``NCOLS`` on any map and never owe a tail run.

When a tile with ``NCOLS = DCOLS`` is issued on a narrowed map, its record
carries ``NCOLS = DCOLS-1`` and the slot remembers the missing column. After
that run passes, the slot is issued once more as a tail run that ends at
logical column ``DCOLS-1``, and the tile is released only after both runs
pass. The tile counts once in the job's status record.

The scratchpad masks writes in 32-bit words, so the tail run starts on the
staging word that holds the missing column and recomputes the columns before
it in that word. A tail run of one column would write zeros over them. The
tail run is ``b + 1`` columns wide, where ``b`` is
``(BOFF + DCOLS - 1) mod g`` and ``g`` is the number of output elements in a
32-bit word (4 for INT8, E4M3 and E5M2, 2 for BF16, 1 for INT32 and FP32).
Because ``b`` is at most 3, the recomputed columns always belong to the same
tile.

.. list-table::
   :header-rows: 1

   * - Field of the tail run
     - Value
   * - ``N0``
     - ``N0 + DCOLS - 1 - b``
   * - ``NCOLS``
     - ``b + 1``
   * - ``BOFF``, ``BBASE``
     - ``(BOFF + DCOLS - 1 - b) mod 32``, and ``BBASE2`` when that position wraps
   * - ``SBASE``
     - moved to the second staging image when ``(N0 mod 32) + DCOLS - 1`` is 32 or more
   * - ``ATT``
     - unchanged

Release
-------

A tile is released when all three results of its last run are in and the
following holds.

* ``chk_vrd_class`` is pass or data exception.
* ``vpu_tend_lane_ok`` and ``vpu_tend_wacc`` are set, ``vpu_tend_poison`` is
  clear and ``vpu_tend_wcount`` equals the expected write count.
* ``saf_tcnt_ok`` is set.
* The tile is not poisoned and its job was not aborted.

The expected write count is computed at issue by ``mld_vpu_writes`` in
``mld_vpu_defs.vh``, the same function that mld_saf uses. Releases can leave
in a different order from tile ``ID`` when a tile was retried, so mld_cmd
must match them by tag and ID.

A window tile gets no checker verdict and no count result, and it is
released on its tile-end record alone. The record must have
``vpu_tend_lane_ok`` and ``vpu_tend_wacc`` set, ``vpu_tend_poison`` clear
and the expected write count. Its release class is data exception when
``vpu_tend_dexc`` is set (a depthwise check that could not be evaluated) and
pass otherwise. A verdict or count result that arrives for a window tile's
slot is ignored.

Recovery decisions
------------------

One finished run is decided per cycle. A run that fails release counts as
unlocated unless the checker class is located.

A run whose verdict is located or unlocated is decided as soon as the
verdict is in, when the table below gives a retry, a witness retry, an
own-map witness run or a third-column witness run and a slot is free. Its tile-end record and count
result can follow hundreds of cycles later, because mld_vpu is still writing
the tile to staging. The retry therefore moves to the free slot with the
tile record, its run number, the witness selects and the owed tail
run, and the failed run's slot waits in the drain state until its tile-end
record and count result are in. mld_vpu and mld_saf keep the state of a run
per slot until its tile end, so the retry cannot be issued on the failed
run's own slot. A poisoned tile-end record of a drained run marks its retry
poisoned. A run that is decided fatal, a failed own-map witness run that is run
again on the new map, and every run when no slot is free, wait for all
three results as before. A failing window tile is
therefore always unlocated. In the table, new columns are the failing role
columns that are not already excluded. A third column means that the new
columns together with the committed ones would exclude three or more
columns, and a narrowing diagnosis means that they would exclude exactly two.
The rows are tried in order and the first one that matches applies.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Action
   * - any
     - passes on a column committed since its issue
     - run again on the current map, ``ATT`` unchanged
   * - any
     - passes
     - release, or the tail run if one is owed
   * - own-map witness run
     - fails or has class data exception, and is not located on a new column
     - commit as described below, run again on the new map with ``ATT`` 2
   * - third run (``ATT`` 2)
     - fails
     - fatal
   * - third-column witness run
     - located again on a column it was run for
     - fatal
   * - first or second
     - located with new columns, a third column
     - third-column witness run
   * - first or second
     - located with new columns, a narrowing diagnosis
     - own-map witness run
   * - first or second
     - located with new columns, one excluded column in total
     - witness retry with those columns excluded
   * - first
     - located with no new columns, or unlocated
     - plain retry on the current map
   * - second
     - located on a column under diagnosis
     - wait for the end of the diagnosis, then decide again
   * - second
     - located only on columns committed since its issue
     - run again on the current map, ``ATT`` unchanged
   * - second
     - unlocated, or located with no new columns
     - fatal

An own-map witness run with class data exception does not pass, because the
role checks of ``F`` were not all evaluated. It is decided as a second run
when it is located on a new column, so it ends fatal when it is itself the
third run. Its passing columns and its commits are decided first, as
described below.

A witness retry excludes the failing columns ``F`` from the map. Each column
in ``F`` gets role witness and keeps the select it had in the failed run.
When that run's verdict arrives, every column of ``F`` whose observer check
failed is committed to the fault map. A witness whose column check is not
evaluable is not transient. It counts as a failing witness, so its column is
committed as permanent. Only a column whose check was evaluated and passed
is transient, and then the map is unchanged. The retry is released only on
its own role checks. Tiles issued while the diagnosis runs use the map
without ``F``. Only one diagnosis runs at a time. A tile that locates other
new columns meanwhile waits for its decision until the diagnosis ends.

A witness retry is used only when ``F`` is the one excluded column. On a
narrowed map a witness would not repeat the computation that failed, because
logical column ``DCOLS-1`` is dropped and the checksum and magnitude weights
are summed over ``DCOLS-1`` columns. A fault that does not show on those
values (a bit stuck at 0 in a column of zero weights, for example) would
pass as a transient and fail the next tile again. A narrowing diagnosis
therefore gets an own-map witness run instead. This is a retry on the map of
the committed columns, the map the failed run had, with ``ATT`` one higher
and the full ``NCOLS``. No column is a witness. Every column keeps the role
and select it had in the failed run, so every column of ``F`` repeats
exactly the computation that failed. Columns of ``F`` stay under diagnosis
as for a witness retry, and new tiles wait until the verdict of the
own-map witness run is in. Every other failed run also waits for that
verdict before it is decided, because a retry on this map would use the
columns of ``F`` again. Retries decided before the diagnosis began are still
issued, and their results are held as for any run that used a column under
diagnosis.

When that verdict is decided, the columns of ``F`` are weighed on the role
checks:

* A column of ``F`` that fails its role check again is committed.
* When the run is unlocated, has class data exception or fails its tile end
  or count, every column of ``F`` is committed.
* When a column of ``F`` passed its role check and was not committed, one
  transient is counted for the tile's job and the column is cleared.

The run is released only when it passes with class pass, its tile end and
its count. Otherwise it is never stored. Unless it is located on a new
column outside ``F``, the tile then runs again on the new map with ``ATT`` 2 (unchanged when the own-map witness run was itself the
third run), with its tail run when that map is narrowed. When it is located
on a new column outside ``F``, that failure is decided by the table as a
located failure of a second run, after the commits above.

A second run that was issued before a diagnosis began can fail on a column
of ``F``. It has no new columns, but the failure is not held against the
tile, because the run computed on a column that was not yet suspected. The
run waits until the diagnosis ends. When the column is committed, every
failing column of the run is now committed, and the tile runs again on the
new map with its ``ATT`` unchanged. When the column is cleared as
transient, the failure is decided as a located failure with new columns,
which gives a witness retry or an own-map witness run as the third run.

A fault that does not come back when its tile runs again is a transient,
whether or not it was located. A plain retry of an unlocated failure that
passes, a witness retry in which a column of ``F`` passes and a passing
third-column witness run are each counted as one transient of the tile's
job. A plain retry of a located failure runs on a map that already excludes
the failing columns, so its pass is not counted. An own-map witness run is
counted as for a witness retry, but on the role checks of ``F``.

A run that passes can still hold values from a column that was committed
while it ran, because it was issued before the fault was located. An FP
error of a stuck low bit can lie below the check bound. Such a run is
therefore run again on the current map, with its ``ATT`` unchanged, and is
counted as a retry. A passing run that gave a role to a column under
diagnosis is not decided until the diagnosis ends. Data, checksum and
magnitude roles count here, witness and mirror roles do not.

A passing run is also held while another run has a located failure with
new columns that the run used and that failure is not yet decided. This
covers a failure whose results come in the same cycle as the passing run's
last result, and a failure that waits for the running diagnosis. Once the
failure starts its diagnosis, the passing run waits for that diagnosis as
above. A witness run is never held, because the failure may wait for its
diagnosis to end. When a passing witness run used such a column, its
verdict still ends the diagnosis, and the run stays in its slot to be
decided again as an ordinary passing run.

A mirror failure does not hold a tile. When the spare is a mirror and its
observer check fails on two decided tiles in a row, the spare is committed.

A new located fault that would exclude a third column first gets its
witness run. This is a retry with the same map, in which the faulty column
computes its own logical column. The fatal decision follows only if that
witness fails again, that is, if the retry is located on one of the columns
it was run for. When the retry passes, the tile is released and the fault
counts as transient. When it fails in another way, the decision table
applies as for any run. The third-column witness run needs no provisional
map, so it does not occupy the diagnosis.

The engine goes fatal when the decision table says so and when a preloaded
map excludes three columns. ``rcv_fatal`` stays high until reset, nothing
more is issued or released, and a release or issue being presented is
withdrawn. ``rcv_fatal_lane`` then holds the failing lane that the tile-end
record of the fatal run reported on ``vpu_tend_lane``, or 255 when its lane
check passed, and ``rcv_fatal_lane_tag`` holds the job tag of that run.

Poison and abort
----------------

``feed_poison_valid`` and a tile-end record with ``vpu_tend_poison`` mark the
slot poisoned. The tile drains but is never released, and one
``rcv_job_err_valid`` pulse carries the tag, ``MLD_ERR_POISON`` and the
address. For an operand that is ``feed_poison_addr``. The tile-end record has
no address, so for a parameter read it is the job's ``PBASE``.

``spm_job_err_valid`` reports a scrubber double-bit error in the scratchpad
half of a running job. It is passed on as one ``rcv_job_err_valid`` pulse
with ``spm_job_err_tag``, ``MLD_ERR_POISON`` and ``spm_job_err_addr``. The
slots are not marked, so mld_cmd must end the job and abort it as it does
for any job error. One report of each source (operand, parameter read and
scrubber) can wait at a time, and a report that arrives while its source
still waits is dropped, because the job ends on the first one.

``cmd_abort_valid`` marks every busy slot of that tag. A marked slot that
waits for a retry or for the release register is freed at once. Slots still
running drain and are then freed. A release already presented stays valid
until ``cmd_rel_ready``, so mld_cmd must discard it.

Ports
-----

The ports below are specific to mld_rcv. The others are described with the
unit interfaces.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``chk_dump_busy``
     - from mld_chk
     - a dumped tile is between its issue and the end of its dump
   * - ``vpu_tend_lane[8]``
     - from mld_vpu
     - failing lane of the tile end, valid when ``vpu_tend_lane_ok`` is clear
   * - ``vpu_tend_dexc``
     - from mld_vpu
     - a depthwise check of a window tile was not evaluable
   * - ``spm_job_err_valid``, ``spm_job_err_tag``, ``spm_job_err_addr``
     - from mld_spm
     - scrubber double-bit error in the half of a running job
   * - ``rcv_fatal_lane[8]``
     - to mld_cmd
     - failing lane of the fatal run, 255 when none
   * - ``rcv_fatal_lane_tag``
     - to mld_cmd
     - job tag of the fatal run
   * - ``rcv_cnt_retry_tag``, ``rcv_cnt_transient_tag``, ``rcv_cnt_repair_tag``
     - to mld_cmd
     - job tag of each counter pulse

Counters and state
------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Tag
     - Pulses
   * - ``rcv_cnt_retry``
     - ``rcv_cnt_retry_tag``
     - once per retry decision (plain, witness, own-map witness, third-column witness, a run again on the new map after an own-map witness run, or a run again on the current map)
   * - ``rcv_cnt_transient``
     - ``rcv_cnt_transient_tag``
     - once per diagnosis in which a column of ``F`` passed, once per passing third-column witness run, and once per passing plain retry of an unlocated failure
   * - ``rcv_cnt_repair``
     - ``rcv_cnt_repair_tag``
     - once per committed column, one per cycle, tag 0 first

Every pulse carries the job tag of the tile it belongs to, which is the tile
that was decided. A repair belongs to the witness run that committed the
column, or to the tile whose mirror failure committed the spare. Data
exceptions are counted by mld_cmd from ``rcv_rel_class`` and ``rcv_rel_tag``.

``cmd_fmap_we`` replaces the committed map and ends any diagnosis. It must
only be used while no tile is in the engine. ``rcv_state`` is the
mld_rcv_fsm state, padded to 8 bits.

.. list-table::
   :header-rows: 1

   * - ``rcv_state``
     - State
   * - 0
     - idle
   * - 1, 2
     - witness retry waiting for issue (2 for the own-map witness run of a narrowing diagnosis)
   * - 3, 4
     - witness retry issued, waiting for its verdict (4 for the own-map witness run)
   * - 5
     - fatal

The shadow copy takes the FSM inputs ``fsm_start``, ``fsm_narrow``,
``fsm_issue``, ``fsm_done``, ``fsm_cancel`` and ``fsm_fatal`` from mld_rcv.
``fsm_narrow`` is asserted while the current map is narrowed and from the
cycle in which a narrowing diagnosis is decided up to the cycle before its
verdict is decided. It is asserted in the decision cycle itself because the
machine leaves state 0 in that cycle and must already know the kind of
diagnosis, so that an own-map witness run waits in state 2 from the first
cycle after its decision.

States 2 and 4 hold new tiles back. A new tile can still be taken in the
decision cycle itself, which is treated as taken before the diagnosis began.
Holding it back would put the whole decision in front of the issue logic in
one cycle, and it is not needed, because the results of such a tile wait for
the end of the diagnosis as those of any run that used a column under
diagnosis.

Recovery cost
-------------

The cost of a fault is what it adds to the job. It is the job's cycles from
doorbell to interrupt with the fault minus the same job's cycles without it,
both started from the same engine state. The limit is one fault-free tile
time plus 100 cycles for every tile that runs again, where the tile time is
measured in the fault-free job from the tile's first array row to its
verdict. A tile's own span from first row to last verdict also holds cycles
spent on the next tile already in flight, so it is reported but not judged.
Tiles issued after the last retried verdict must run once at the fault-free
rate. ``make test-top_repair_cost_full`` and
``make test-top_transient_cost_full`` measure these figures.

Verification
------------

``make test-rcv_unit`` runs dv/rcv/mld_rcv_tb.sv at the reduced size with the
bound checker mld_rcv_chk. The testbench plays the checker, mld_vpu and
mld_saf from a column fault model and compares every issued map with a map
it builds by listing the healthy columns.

.. list-table::
   :header-rows: 1

   * - Part
     - Result
   * - every fault map of up to two columns and all 165 three-column maps
     - 232 maps, three-column maps fatal with no issue, the rest exact
   * - clean, transient, permanent data and checksum column
     - fault map, retries, transients and repairs as expected, all tiles released once
   * - second permanent column
     - narrowed map, four-column tail runs of the INT8 output issued, all tiles released
   * - unlocated once
     - one plain retry, one transient with the tile's tag, all tiles released
   * - third permanent column, unlocated twice
     - fatal, the third column after its third-column witness run
   * - transients on two tiles, the second located while the first diagnosis runs
     - the second waits, two retries and two transients, one on each tag
   * - witness check not evaluable
     - column committed, one repair, no transient
   * - transient fault on a third column
     - one third-column witness run, one transient, all tiles released
   * - window tiles, also on a narrowed map
     - released on the tile end alone, issued with full ``NCOLS``, no tail run
   * - window lane mismatch once, twice
     - one plain retry, one transient and all tiles released, or fatal with the lane on ``rcv_fatal_lane``
   * - window depthwise check not evaluable
     - released once with class data exception
   * - dumped tiles, clean, with a transient and with a second permanent column
     - no dumped run issued while the played ``chk_dump_busy`` is high, results as without the dump
   * - scrubber error for job 1
     - one job error with tag 1 and the reported address
   * - lane mismatch, unlocated once
     - one plain retry, one transient with the tile's tag, all tiles released
   * - mirror failing on consecutive and on separate tiles
     - spare committed only in the first case
   * - poisoned operand
     - one job error, that tile never released
   * - abort of one job while its tiles run
     - its unreleased tiles are never released (one presented release excepted), the other job's tiles all are
   * - every other tile-end record and count sent up to 80 cycles after the verdict, in all cases above
     - the same results, with at least one retry decided before its tile end
   * - passing run of a later tile on a lower slot, its last result in the cycle of a located verdict on column 2
     - tile held through the diagnosis, run again without column 2 after the commit, then released
   * - passing run on column 5 while a located failure on column 5 waits for the diagnosis of column 2
     - tile held, witness run of column 2 kept after its verdict, both run again without column 5 after its commit
   * - second run located on column 2 while another tile's diagnosis of column 2 runs
     - no fatal error, the run goes again with ``ATT`` 1 after the commit, or gets a witness retry with ``ATT`` 2 when column 2 passes
   * - passing verdict with a failed count, and with a failed tile end, on a column under diagnosis
     - plain retry counted within 3 cycles of the last result and issued before the witness verdict
   * - column 2 committed, located failure on column 8 that repeats on the own-map witness run
     - ``rcv_state`` 2 and then 4, witness run with the failed run's roles, selects and full ``NCOLS``, no new tile taken meanwhile, column 8 committed, tile run with ``ATT`` 2 and ``DCOLS-1`` columns and then its tail run, two retries, no transient
   * - the same failure that passes on the own-map witness run
     - ``rcv_state`` 2 and then 4, witness run released, one transient, map unchanged, the next tile runs on column 8
   * - the own-map witness run of column 8 held for issue behind a tile in the issue register, a new tile offered throughout
     - ``rcv_state`` 2 in every cycle from the first after the decision until the issue, then 4 and 0, no new tile taken before the verdict, the held tile released only after it
   * - a new tile offered in exactly the decision cycle of the own-map witness run of column 8, which fails again
     - tile taken in that cycle and held through the diagnosis, then run again without column 8 and with its tail run, retries 2 and 1 by tag
   * - no column committed, a failure located on columns 3 and 5 whose own-map witness run passes them and fails on column 6
     - ``rcv_state`` 2, 4, 1, 3 and 0, a witness retry of column 6 with ``ATT`` 2, two transients, map unchanged
   * - column 2 committed, a bit of column 8 stuck at 0 that shows only on non-zero weights, three tiles
     - only the first run and its own-map witness run fail, column 8 committed, two retries on the first tile, no transient, the later tiles run once with their tail runs

In every case the retry pulses of each tag must equal the runs issued
again for that tag, transients must carry the tag of the faulty tile and
repairs the tag of the witness run or mirror tile. A run issued again
with an unchanged ``ATT`` counts as a run issued again. The last ten rows
are directed cases, in which the testbench sends each verdict, tile-end
record and count in a chosen cycle and checks when runs are issued and
released and when a retry is counted.

The bound checker asserts that every enabled logical column is placed on
exactly one healthy column, that no issued map excludes more than two
columns, that a tile is accepted only into a free slot, that a release has a
passing verdict, tile-end record and count, that a window tile never owes a
tail run, that a repair is counted only with a committed column, that
issue and release hold until taken, that no new tile is taken in states 2
and 4, and that an own-map witness run is only in states 2 and 4. Two more
rules make the last one provable by induction in ``make proof-rcv_release``.
At most one slot carries the witness flag, and none does in states 0 to 2.

The same test at the full size passed once by hand, before the directed
cases of the ``rcv_state`` sequence were added. It is not in ``make test``
because its build takes several minutes.
