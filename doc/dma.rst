DMA (mld_dma)
=============

mld_dma moves data between memory and the scratchpad over one AXI4 manager
port with 256-bit data, 40-bit addresses and 4-bit IDs. Every burst is INCR
with ``size`` 5, at most 16 beats, ``cache`` 4'b0011 and ``prot`` 3'b000,
and no burst crosses a 4 KiB boundary. Loads and stores run in separate
pipelines, and descriptor fetches and status writes from mld_cmd share the
same port.

The channel logic is split into one module per AXI channel
(``mld_dma_ar``, ``mld_dma_r``, ``mld_dma_aw``, ``mld_dma_w``,
``mld_dma_b``), so that mld_saf can instantiate shadow copies. Two instances
of ``mld_dma_agen`` turn transfers into bursts, and ``mld_dma_stage`` reads
the staging data of stores from the scratchpad. ``mld_dma_xchk`` checks each
transfer against its window and alignment rules and queues it by direction.
``mld_dma_slots`` holds the slot tables of both directions, records errors,
reports completions and follows the life of each tag. ``mld_dma`` itself
contains the instances and the scratchpad port arbiter.

Transfers
---------

A transfer (``MLD_XF_*`` record) is ``CNT2`` groups of ``CNT1`` sets of
``CNT0`` runs. Run ``(i0, i1, i2)`` starts at
``MBASE + i0*MSTR0 + i1*MSTR1 + i2*MSTR2`` in memory and at
``SBASE + i0*SSTR0 + i1*SSTR1 + i2*SSTR2`` in the scratchpad, and it is
``RUN`` bytes long. Strides are unsigned. ``DIR`` 0 is a load and 1 is a
store. The record must follow these rules:

.. list-table::
   :header-rows: 1

   * - Field
     - Rule
     - Otherwise
   * - ``MBASE``, ``MSTR0..2``
     - multiples of 32
     - refused with ``MLD_ERR_ALIGN``
   * - ``SBASE``, ``SSTR0..2``
     - multiples of 32
     - refused with ``MLD_ERR_ALIGN``
   * - ``RUN``
     - multiple of 4
     - refused with ``MLD_ERR_ALIGN``
   * - every memory byte of the transfer
     - inside ``[cmd_win_base, cmd_win_limit)`` of the transfer's tag
     - refused with ``MLD_ERR_XF_WINDOW``

A transfer with ``RUN`` below 4 or any count of zero moves nothing and
completes with ``MLD_ERR_NONE``. The window check computes the last byte
from the counts and strides before any burst is issued, so a refused
transfer puts nothing on the bus. Its completion carries ``MBASE`` as the
address. ``dma_xf_ready`` accepts one transfer every seven cycles because
the check is pipelined over that many stages. Two checked transfers can
wait in each direction's queue, and each direction runs up to four
transfers at once.

Runs of 32, 64 or 128 bytes whose ``MSTR0`` and ``SSTR0`` both equal
``RUN`` follow each other on both sides, so the ``CNT0`` runs of each set are
merged into one run of ``CNT0 * RUN`` bytes when that is below 4096 beats. A
tile image store is such a transfer, and it leaves as bursts of 16 beats.
Each run is cut into bursts of at most 16 beats that end at 4 KiB
boundaries, and a burst never spans two runs. When ``RUN`` is not a multiple
of 32, the last beat of each run is partial. A load then writes only the
lanes inside the run, and a store clears the strobes of the bytes past the
run.

Loads
-----

A load burst takes a free read ID (16 in all, shared with descriptor
fetches) and records its scratchpad address in that ID's entry. Every R beat
is written straight into the scratchpad at its entry's next address, so
beats of different IDs can interleave and no reorder buffer is needed. A
load completes when its last beat has been accepted by the scratchpad.

Stores
------

A store burst is first read from the scratchpad into the staging buffer,
which holds 32 beats in burst order. Only when every beat of the burst is
there and none is poisoned is the burst's AW issued. Its W beats follow in
AW order, and they can reach the port before the AW handshake completes,
which AXI4 allows.
WSTRB comes from the transfer's ``STRB`` pattern, which covers four beats
and repeats along the run: beat ``j`` of a run uses ``STRB[32*(j mod
4)+31:32*(j mod 4)]``. In a merged run the pattern restarts at every
original run, so every row of a tile image gets its strobes. Note that a
pattern that clears the leading bytes of beat 0 also clears them in beats 4,
8 and so on. The partial last beat of a run is trimmed as described above.
Up to eight writes are open, each with its own ID from 0 to 7. A store
completes when the last B response has arrived. With the completion,
``dma_st_beats_valid`` reports the number of W beats that were sent on
``dma_st_beats``, with the store's ``dma_st_id`` and ``dma_st_tag``.

The staging buffer keeps its beats in two banks of single-port macros
(even and odd beats, ten fakeram7_64x28 each, of which 16 words are used).
A bank writes on every other cycle and reads on the cycles between, and the
other bank runs in the opposite phase, so a stream of beats is written and
read at one beat per cycle each. A beat that arrives in its bank's read
phase is held for one cycle in a register. Four beats are kept ready for the
W channel in a small flop queue, and a beat bypasses the banks when nothing
older waits in them. A beat therefore reaches the W channel one cycle
after its scratchpad response while the banks are empty. Once beats wait in
the banks, every later beat takes the bank path until they have drained,
and it reaches the flop queue two to three cycles after its response.

The W channel pops the flop queue in AW order, and it sends or discards a
store beat only while the queue's valid is asserted. This wait is needed
because a burst is announced to the AW channel as soon as its last beat
has left the scratchpad, which can be before that beat has passed the
banks. A short burst that follows a stalled W channel would otherwise pop an
empty queue and leave every later beat one place behind its burst. While
the banks deliver one beat per cycle the queue is never empty, so the wait
costs no throughput.

Load writes and staging reads share the single 256-bit scratchpad port and
take turns when both are waiting. Each direction alone sustains one beat per
cycle. When loads and stores run at the same time they share that one beat
per cycle of scratchpad bandwidth.

Descriptor fetches and status writes
------------------------------------

``cmd_dsc_req_addr`` must be 128-byte aligned, as every ring slot is. One
fetch is in flight at a time. It is a
single 4-beat burst that goes ahead of load bursts, and its beats arrive on
``dma_dsc_rsp_*`` in order with ``dma_dsc_rsp_last`` on the fourth.
``dma_dsc_rsp_err`` is ``MLD_ERR_FETCH`` on a beat that came back with
SLVERR or DECERR.

A status write is one beat at ``cmd_sts_req_addr`` with
``cmd_sts_req_strb`` as WSTRB. One is in flight at a time, ahead of store
bursts, and ``dma_sts_done_valid`` answers it with ``MLD_ERR_WR_SLV``,
``MLD_ERR_WR_DEC`` or ``MLD_ERR_NONE`` on ``dma_sts_done_err``.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - ``dma_xf_done_err``
     - ``dma_xf_done_addr``
   * - SLVERR or DECERR on a read beat
     - ``MLD_ERR_RD_SLV``, ``MLD_ERR_RD_DEC``
     - first address of the burst
   * - SLVERR or DECERR on a write response
     - ``MLD_ERR_WR_SLV``, ``MLD_ERR_WR_DEC``
     - first address of the burst
   * - poisoned staging lane
     - ``MLD_ERR_POISON``
     - scratchpad byte address of the first poisoned lane
   * - refused transfer
     - ``MLD_ERR_ALIGN``, ``MLD_ERR_XF_WINDOW``
     - ``MBASE``

After a read error the rest of the burst is accepted and discarded. The
first error of a tag halts that tag. No further burst of the tag is issued,
its queued transfers are dropped, and its open bursts drain, but read data
of the tag is no longer written into the scratchpad. The failing transfer
then completes once with the error. Every other transfer of the tag that
finishes while the tag is halted gives no completion, so you see exactly one
completion for the job from then on. The tag leaves the halted
state as soon as none of its transfers is left in mld_dma. A transfer that
you send for a halted tag is dropped without a completion, so mld_cmd must
end the job when it sees the error. The other tag is never affected.

``cmd_abort_valid`` with ``cmd_abort_tag`` has the same effect on the tag
without reporting an error. When none of the tag's transfers is left,
``dma_abort_done`` pulses for one cycle. Transfers that the abort dropped or
cut short never complete. Descriptor fetches and status writes are never
aborted.

Bursts that finished before the error keep the data they wrote.

Shadow state
------------

``dma_rd_state`` is ``{ar_state[20:0], r_state[19:0]}`` and ``dma_wr_state``
is ``{aw_state[8:0], w_state[11:0], b_state[7:0]}``. Each part is the
register state of one channel module, so a shadow copy of that module fed
from the same inputs must match it in every cycle.

Every register of ``w_state`` resets to zero, and ``m_axi_wlast`` is low
after reset. The lowest bit of ``w_state`` is the drop flag of the job queue
head. It is payload and is not reset, so a shadow comparison must ignore it
while the queue is empty.

Results
-------

``dma_unit`` (``dv/dma/mld_dma_tb.sv``) connects mld_dma to its own AXI4
memory model (``dv/dma/mld_dma_axi_mem.sv``) and a scratchpad model. The
memory has a configurable latency, random READY and VALID, and returns the
beats of different IDs interleaved in random order. The test covers random
2-D and 3-D transfers with partial runs and strobes, store runs of up to 38
beats that start and end inside a beat, bursts split at 4 KiB, SLVERR and
DECERR on the first, last and a middle beat, poisoned staging data, window
and alignment refusals, abort, descriptor fetches and status writes, a reset
in mid-traffic and a transfer in the first cycle after reset. Every
completion is checked against byte-level reference copies of memory and
scratchpad. In the first cycle after each reset the testbench checks that
the W channel registers read zero with WLAST low, and that the channel state
equals the state after the first reset. The five duplicated valids are
compared with their valids in every cycle. A watchdog fails the test after
50,000 cycles without a handshake or after 400,000 cycles in all, so a hang
ends as a failure rather than at the wall-clock limit.

.. list-table::
   :header-rows: 1

   * - Measurement (read latency 200 cycles, write response latency 20)
     - Result
   * - load of 1024 beats, beats per cycle while data flows
     - 1.000
   * - store of 1024 beats, beats per cycle while data flows
     - 1.000
   * - the same store with 200 cycles of write response latency
     - 0.616
   * - most reads open
     - 16
   * - most writes open
     - 8

The rates were measured by ``make test-dma_unit`` on commit ``a2a4d34``,
and the run on ``4891269``, before the W channel was made to wait for its
flop queue, gave the same figures. Eight open writes hold 128 beats, so a store
slows down when write responses take longer than about 110 cycles.

The bound checkers in ``dv/dma/mld_dma_chk.sv`` assert that VALID holds with
a stable payload until READY, that no burst crosses 4 KiB, that WLAST is on
the last beat, that at most 16 reads and 8 writes are open, that IDs are
allocated only when free and answered only when busy, and that the staging
queues never overflow. For the staging banks they assert that a bank never
reads and writes in one cycle, that each bank writes only in its own phase,
that a held beat is written in the next cycle, that the buffer never holds
more than 32 beats, and that the W channel never pops an empty buffer.
``top_rand_staging_lag_pool`` runs pooling jobs with short store bursts at
the top level after columns were committed, which sends beats through the
banks just before such a burst, and compares every output with the model.
