Verification
============

Every expected value in the test suite comes from one transaction-level
reference model or from an independent implementation, never from the
design. The model is written from the specification pages alone, without
reading the RTL. Where the model and the RTL disagree, the specification
decides which one is fixed.

Reference model
---------------

The model is C99 in ``dv/model`` (``mld_model.c`` for formats, tiles and the
checker, ``mld_model_job.c`` for descriptors, recovery and jobs). It is built
with ``-O2`` and no machine-specific flags, as a shared library for Python
(``build/model/libmld_model.so``) and as C sources compiled into Verilator
testbenches. The sources are also valid C++, because Verilator compiles them
as C++.

.. list-table::
   :header-rows: 1

   * - Entry point
     - Use
   * - ``mld_model_job``
     - top-level scoreboard: descriptor and memory image in, C, dump area, status record and counters out
   * - ``mld_model_tile``
     - unit testbenches: logical outputs, finished physical rows, mld_cse sums and the verdict record of one tile
   * - ``mld_model_recover``
     - mld_rcv decision for one verdict (release, retry with witnesses, commit, fatal)
   * - ``mld_model_validate``, ``mld_model_crc32``
     - descriptor error code and CRC-32
   * - ``mld_model_decode``, ``mld_model_unpack``, ``mld_model_encode``, ``mld_model_fma``
     - format helpers for mld_feed, mld_pea and mld_vpu tests
   * - ``mld_model_set_stuck``, ``mld_model_set_hook``
     - replace one physical column's pass results (stuck output bit, or a callback that sees the column's operands)

You import the DPI functions from ``mld_model_pkg`` and compile
``mld_model.c``, ``mld_model_job.c`` and ``mld_model_dpi.c`` with the
testbench. Verilator passes only fixed-size unpacked arrays to the open-array
arguments, so you copy memory into a fixed-size byte array before calling
``mld_model_job_dpi``. The option words select the build (``ROWS``,
``DCOLS``, scratchpad size), the tile height M_t, the ring index, the
committed fault map and the rule for ``n``.

Model decisions
---------------

These points were open in the specification and are fixed by the model.
The integrator aligns the units with them.

.. list-table::
   :header-rows: 1

   * - Point
     - Decision
   * - tile height
     - ``min(M, 256)`` unless the option word gives M_t
   * - tile order and stripes
     - M-tiles outer, N-stripes inner. A stripe is ``DCOLS`` wide, or ``DCOLS - 1`` with two committed columns, starting where the previous one ended
   * - unused data columns of an edge tile
     - role off, not summed and not checked
   * - check row order
     - digit 0, digit 1, digit 2, magnitude, weight check
   * - format pairs
     - INT8 inputs allow INT8 and raw INT32 output, FP inputs allow E4M3, E5M2, BF16 and raw FP32. Others give FORMAT
   * - flags
     - clip without INT8 output, ReLU with raw output, and dump with check rows off give FLAGS
   * - K limit
     - ``4608 * SPM_KIB / 512`` for 8-bit operands, half of it when A or B is BF16
   * - regions for WINDOW and ALIGN
     - A, B, C and status always, parameters unless the output is raw, dump when flagged
   * - status on a failed descriptor
     - never written after a CRC failure. Otherwise written when the status address is aligned and inside the window
   * - dump area
     - 4 KiB per tile in planner order. Words 0 to 255 hold the checksum column, 256 to 511 the magnitude column, 512 onward the recombined checksum row by logical column (the corner at ``512 + DCOLS``), and 576 onward the magnitude row
   * - INT8 requantization
     - ``q = rne((acc + bias) * multiplier / 2^shift) + zero point``, then ReLU at the zero point, clip, and saturation to INT8
   * - FP output
     - ``fmaf(acc, scale, bias)``, ReLU, then round to nearest even with saturation of finite values (E4M3 also saturates infinity)
   * - witness without an evaluable check
     - counted as transient
   * - narrowed retry
     - the stripe's last column is computed afterwards by a one-column tile

The INT8 and FP epilogue follow the architecture as read, because the
post-processor page is not written yet. They will be aligned with it.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Target
     - Covers
   * - ``model_py``
     - ``make test``
     - decode of every code against ml_dtypes, encode with round to nearest even against ml_dtypes, 12,000 MACs against softfloat ``f32_mulAdd`` (random bits, narrow products, subnormal accumulators), upward adds against softfloat, CRC-32 against zlib, the accumulation order against a softfloat emulation, INT8 tiles against NumPy, the 2x2 example with its checksums, 54 fault-free FP tiles in six value sets, the subnormal counterexample, stuck output bits and a weight fault located, mirror failure as observer, job-level requantization, raw output, permanent and transient repair, the remap with wide-column faults, and every descriptor error code up to RESERVED
   * - ``model_dpi``
     - ``make test``
     - the 2x2 job and descriptor CRC through the DPI package in Verilator
   * - ``falsealarm``
     - ``make falsealarm``
     - 100,000 fault-free FP tiles (M_t 30 to 64, K 30 to 96, 32 columns, E4M3, E5M2 and BF16) in the sets (-1,1), (-100,100), cancelling columns, tiny values, all-negative B columns and +-0.5 weights with zero row sums. It fails at one false alarm or more and reports the old rule ``n = b`` beside the specified one

Results
-------

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``model_py``
     - passes in about 6 s
   * - ``model_dpi``
     - passes, about 15 s of which is the C++ build
   * - ``falsealarm``
     - 0 false alarms and 0 data exceptions in 100,000 tiles (about 16,667 per set), with the specified ``n`` and with ``n = b``. The run takes about 7 minutes

Cover points
------------

The top-level testbench records these cover points:

* every verdict class, with located faults in a data, the checksum and the magnitude column
* a witness that fails again (permanent) and one that passes (transient)
* a mirror failure on two consecutive tiles
* one and two committed columns, and a fault in the spare after remap
* a non-finite operand, and a non-finite result with finite operands
* every descriptor error code and every bus error code
* M_t of 1, an odd M_t, 256, and K not a multiple of ``ROWS``

Not covered yet
---------------

* Every top-level test named in doc/design_review.rst is still to be written.
* The model has no accumulator ECC, element counters, post-processor lane check or store beat counts, so those verdict inputs come only from the RTL tests.
* Bus errors, poison and the watchdog are outside the model. The testbench sets those status codes itself.
* Depthwise convolution, pooling and the residual add are not modelled. The depthwise check rule (a pixel of ones through every lane, compared with the filter tap sum formed outside the lane) is to be tested once the unit exists.
* The stuck-at campaign (fault_campaign.rst) covers one narrow PE only. The wide PE, the load pipelines, the broadcast tree and the other units have no stuck-at figures.
