Overview
========

Malindang-NPU computes ``C = A x B`` tile by tile on a weight-stationary
array and checks every output tile with algorithm-based fault tolerance, as
described in "Algorithm-based Fault Tolerance for RISC-V Vector Processors
in Safety-critical AI Applications" (section III) and "ABFT and partial
reconfiguration for a fault-tolerant matrix multiplier" (section III). A
row of column sums is appended to A and a column of row sums to B, the
extended product is computed by the same array, and the checker compares
the result's row and column sums with the checksum row and column. A
column that fails its check points at the faulty array column, which is
replaced by an equal-place shift onto a spare column.

Data flow
---------

Software writes descriptors into a ring in memory and writes the doorbell
register. mld_cmd fetches and checks each descriptor, plans the job as
loads, tiles and stores, and hands them to the other units. mld_dma moves
operands from memory into the scratchpad (mld_spm). mld_feed reads a
tile's operands from the scratchpad, unpacks them, skews them and drives
the array (mld_pea). mld_cse taps those streams and appends the checksum
rows and columns. mld_acc adds each pass into the tile's partial sums. On
the last pass the finished rows go to the checker (mld_chk) and to the
post-processor (mld_vpu), which writes the result into a staging buffer in
the scratchpad. mld_rcv turns each verdict into a release, a retry or a
fatal error, and owns the fault map. Only a released tile is stored to
memory by mld_dma. mld_saf watches the control logic and reports to the
SoC safety controller.

.. code-block:: text

   AXI4-Lite --> mld_cmd --(loads, stores, descriptors)--> mld_dma <==> AXI4 256-bit
                   | tiles                                    |
                   v                                          v
   mld_rcv --> mld_feed --rows--> mld_pea --> mld_acc --> mld_chk --verdict--> mld_rcv
                 |  ^ check rows     ^ map        |  \--> mld_vpu --> mld_spm (staging)
                 v  |                             |
               mld_cse                       mld_saf --> alarms

Pages
-----

The specification is split into these pages:

.. list-table::
   :header-rows: 1

   * - Page
     - Contents
   * - interface.rst
     - ports, registers, descriptor, status record, error codes, reset
   * - numerics.rst
     - formats, accumulation order, check rows, the FP threshold
   * - conv.rst
     - convolution, depthwise convolution and pooling, their descriptor fields, validation and checks
   * - units.rst
     - the signals between the units
   * - pea.rst, feed.rst, acc.rst, chk.rst, spm.rst, dma.rst, cmd.rst, rcv.rst, vpu.rst, saf.rst
     - the units
   * - verification.rst
     - reference model, testbenches and test list
   * - fault_campaign.rst
     - stuck-at campaign on one PE
   * - implementation.rst
     - synthesis, timing and layout
   * - design_review.rst
     - review findings and the tests that cover them
