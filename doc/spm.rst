Scratchpad (mld_spm)
====================

The scratchpad holds ``SPM_KIB`` KiB in 16 banks that are interleaved every
16 bytes. A bank word is four 32-bit lanes, and every lane is its own
``mld_ram_sp`` of 39 bits (32 data bits and a 7-bit Hsiao SECDED code), so a
write of whole lanes never needs a read-modify-write. At 512 KiB each lane is
one ``fakeram7_2048x39`` macro. At 64 KiB the lanes are 256 deep, a shape
that has no ASAP7 macro, so ``mld_ram_sp`` stops elaboration when you build
that size with ``MLD_ASAP7_MACROS`` defined.

Address map
-----------

Addresses are byte addresses aligned to the width of the port.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
   * - lane within the bank word
     - ``[3:2]``
   * - bank
     - ``[7:4]``
   * - row (bank word index)
     - ``[SPM_AW-1:8]``

A 512-bit request covers the four banks ``{addr[7:6], 2'b00}`` to
``{addr[7:6], 2'b11}`` of one row, and a 256-bit request covers the two banks
``{addr[7:5], 1'b0}`` and ``{addr[7:5], 1'b1}``. Bit ``i`` of a write mask or
poison vector belongs to the 32-bit lane at byte offset ``4*i``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Client
     - Request
     - Response
   * - mld_dma
     - ``dma_spm_req_valid``, ``spm_dma_req_ready``, ``dma_spm_req_write``, ``dma_spm_req_addr``, ``dma_spm_req_wdata[256]``, ``dma_spm_req_wmask[8]``
     - ``spm_dma_rsp_valid``, ``spm_dma_rsp_data[256]``, ``spm_dma_rsp_poison[8]``
   * - mld_feed activations
     - ``feed_act_req_valid``, ``spm_act_req_ready``, ``feed_act_req_addr``
     - ``spm_act_rsp_valid``, ``spm_act_rsp_data[512]``, ``spm_act_rsp_poison[16]``
   * - mld_feed weights
     - ``feed_wgt_req_valid``, ``spm_wgt_req_ready``, ``feed_wgt_req_addr``
     - ``spm_wgt_rsp_valid``, ``spm_wgt_rsp_data[512]``, ``spm_wgt_rsp_poison[16]``
   * - mld_vpu read
     - ``vpu_rd_req_valid``, ``spm_vrd_req_ready``, ``vpu_rd_req_addr``
     - ``spm_vrd_rsp_valid``, ``spm_vrd_rsp_data[512]``, ``spm_vrd_rsp_poison[16]``
   * - mld_vpu write
     - ``vpu_wr_req_valid``, ``spm_vwr_req_ready``, ``vpu_wr_req_addr``, ``vpu_wr_req_wdata[512]``, ``vpu_wr_req_wmask[16]``
     - none
   * - status
     - ``cmd_job_active[2]``
     - ``spm_ecc_corr[4]``, ``spm_ecc_corr_job[8]``, ``spm_scrub_dbe_valid``, ``spm_scrub_dbe_addr``, ``spm_job_err_valid``, ``spm_job_err_tag``, ``spm_job_err_addr``, ``spm_scrub_alarm``

Requests and responses
----------------------

A request is accepted in the cycle in which valid and ready are both high.
Ready is computed in the same cycle from every client's valid and address,
so your valid must never depend on the scratchpad's ready. A read is answered
exactly three cycles after it was accepted (accepted in cycle 0, response
valid in cycle 3), with no backpressure. Responses of one client therefore
come back in request order. A write takes effect for every read that is
accepted in a later cycle, on any port.

After reset is released, the scratchpad spends one cycle per row (256 cycles
at 64 KiB, 2048 at 512 KiB) writing zero with a valid code into every row,
and it holds every ready low meanwhile. Memory that you never wrote
therefore reads as zero without poison.

Arbitration
-----------

Arbitration is per bank. In every cycle the requests are granted in a fixed
order, and a request is granted only if none of its banks has already been
taken in that cycle:

#. the scrubber, when its slot is due,
#. clients that have waited four cycles or more, in the order mld_dma, vpu
   write, vpu read, feed activations, feed weights,
#. feed activations, then feed weights,
#. mld_dma, vpu write, vpu read,
#. the scrubber, when it is allowed to take an idle bank.

Every client request covers exactly one group of four banks
(``addr[7:6]``), and two requests in the same group always share a bank, so
the order above reduces to one rule per group. A client is granted when it
is valid, its banks are not taken by a due scrubber slot, and no client
ahead of it in the order is eligible in the same group. The order of the
clients comes from the registered wait counters and from a register of the
clients that passed a waiting one, so only the group compare and one level
of masking lie between a client's address and every ready.

A client that is granted while another client of its group has waited four
cycles or more falls behind that client until that client is granted. Without
this rule, mld_dma, vpu write and vpu read could each pass a waiting feed
weights request twice (once before and once after it has waited four cycles),
and feed weights could wait 12 cycles instead of nine.

A client that has waited four cycles cannot be passed by a client that has
not. Every blocked cycle after that is spent on a grant to the scrubber or to
a waiting client ahead of it, and each of those can be served only once in
that time, which gives the bounds below. They hold for any traffic in which
every client holds its request until it is accepted, and ``make
proof-spm_clients`` proves them for that traffic.

.. list-table::
   :header-rows: 1

   * - Client
     - Worst-case wait (cycles with valid high and ready low)
     - Measured in ``spm_unit``
   * - mld_dma
     - 5
     - 5
   * - vpu write
     - 6
     - 6
   * - vpu read
     - 7
     - 7
   * - feed activations
     - 8
     - 8
   * - feed weights
     - 9
     - 9

The measured figures come from the hammer phase of the test, in which every
client requests in every cycle and all of them address the same four banks.
They, the measured sweep time and the feed rate below were recorded by
``make test-spm_unit`` on commit ``a2a4d34``, and match those of the run on
``31227bd``, before the passing rule above and the scrubber write-back
change. The bound checker fails ``spm_unit`` on any wait past its bound.

Same-address collisions
-----------------------

Two requests that touch the same address in one cycle always touch the same
bank, so they are never both accepted. The one that comes first in the
arbitration order is accepted and the other one waits, so its ready stays
low. The later one then sees the effect of the earlier one. For example, a
feed read and a vpu write to the same row in one cycle return the old data
to the feed and write afterwards, while a dma write and a feed read in the
same cycle write first only if the dma request has already waited four
cycles.

Error correction
----------------

Every read returns corrected data. A lane with an uncorrectable word sets its
poison bit, and its data bits are undefined. ``spm_ecc_corr`` gives the
number of corrected lanes among the reads whose responses were valid in the
previous cycle, scrubber reads included, and saturates at 15.
``spm_ecc_corr_job`` splits the same corrections by the half of the
scratchpad that holds the lane, bits ``[3:0]`` for the lower half (tag 0)
and ``[7:4]`` for the upper half (tag 1), each saturating at 15.

Scrubber
--------

The scrubber walks every bank word in address order (bank first, then row).
It reads one bank word, and if a lane was corrected it writes the corrected
value back into that lane only. The write-back is skipped for a lane that a
client wrote after the scrubber read it. A double-bit error is reported with
a one-cycle pulse on ``spm_scrub_dbe_valid`` and the byte address of the
lowest uncorrectable lane of the word on ``spm_scrub_dbe_addr``. The word is
left as it is, so it is reported again on every sweep until a client
rewrites the lane.

Every report also goes to exactly one of two places. When the job whose tag
owns the half of the address is running (``cmd_job_active``), the report
pulses ``spm_job_err_valid`` with that tag on ``spm_job_err_tag`` and the
address on ``spm_job_err_addr``, and mld_rcv ends the job with
``MLD_ERR_POISON``. Otherwise ``spm_scrub_alarm`` pulses for the non-fatal
alarm of mld_saf. All of these outputs are registered and pulse together
with ``spm_scrub_dbe_valid``, one cycle after the scrubber's own report.
mld_cmd keeps the address of the last report in the ``SCRUB_ADDR`` register,
so software can find the word whichever way the report went.

The scrubber may use an idle bank once eight cycles have passed since its
last access, and it takes its bank ahead of every client once 16 cycles have
passed. A write-back that client writes have made empty ends in the cycle of
the last such write, so the read of the next word can still take the forced
slot. Two scrubber accesses are therefore never more than 16 cycles apart
(``make proof-spm_scrub``). A full sweep therefore takes at most 16 cycles per bank word, plus 16
cycles for every word that needs a write-back.

.. list-table::
   :header-rows: 1

   * - Size
     - Bank words
     - Sweep bound (cycles)
     - Sweep bound at 400 MHz
     - Measured in ``spm_unit``
   * - 512 KiB
     - 32768
     - 524,288
     - 1.31 ms
     - not simulated
   * - 64 KiB
     - 4096
     - 65,536
     - 164 us
     - 33,088 (idle clients)

Bandwidth
---------

The two feed ports cover eight of the sixteen banks in a cycle. When they
stream consecutive rows while mld_dma requests in every cycle and the vpu
writes one row in four cycles, each feed port is accepted in 99.6% of the
cycles in ``spm_unit``. A feed stall can only come from a client that has
waited four cycles or from the scrubber's forced slot.

Verification
------------

``spm_unit`` (``dv/spm/mld_spm_tb.sv``) runs the 64 KiB build against a
reference memory. It checks every response of every client for data and
poison, checks that corrections are counted, injects single-bit and
double-bit errors by writing the ``mem`` arrays of the RAM models, checks
that the scrubber repairs and reports them within one sweep, and prints the
sweep time, the longest wait of every client and the feed rate. Words with
several double-bit lanes, lane 0 among them, check that the report names the
lowest one. The test changes ``cmd_job_active`` between sweeps and checks
that each report reaches the running job of its half or the alarm, and that
both tags and the alarm were seen. A further phase injects single-bit errors
into a chosen set of lanes of one 64-byte block, reads it once, and requires
exactly that many corrections, all in the field of the block's half. The bound
checker ``dv/spm/mld_spm_chk.sv`` asserts that grants never share a bank,
that every grant equals that of a reference arbiter which walks the ordered
list one client at a time, that every scrubber report reaches exactly one
job or the alarm, that reads answer in exactly three cycles, that the scrubber's forced slot is
always granted and that no client waits past its bound. ``common_secded``
checks the codec on 400 words for every single-bit and double-bit error,
and ``common_fifo`` runs ``mld_fifo`` at depths 1, 3, 4, 8 and 16 and
``mld_fifo_ram`` at depths 3, 4, 8 and 16 on the same random pushes, pops and
stalls. Each FIFO is compared with its own queue model, the two FIFOs of a
depth must agree in every cycle, and the run covers pushes held at full, pops
held at empty, one push and one pop in every cycle for 1,000 cycles, and ten
resets in mid-traffic.

At the top level, ``top_scrub_poison`` breaks two bits of an operand word
of a running job, once where the feed reads the word first and once just in
front of the scrubber, and requires POISON with that word as the error
address and a bit-exact job after it. ``top_count_jobs`` corrects one
operand word of the second of two running jobs and requires its corrections
in that job's status record only.
