Convolution, depthwise convolution and pooling
==============================================

Besides GEMM the engine runs four window operations on feature maps in the
native layout ``[ceil(C/32)][H][W][32]``. A convolution runs on the array as
a GEMM over output pixels, with mld_feed generating the A rows (im2col).
Depthwise convolution and pooling run in the mld_vpu lanes, one lane per
channel, with mld_feed streaming each window to them.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Operation
     - Runs on
     - Checked by
   * - 0x02
     - convolution
     - array, im2col rows
     - checksum row and column, as GEMM
   * - 0x03
     - depthwise convolution
     - mld_vpu lanes
     - window-sum identity, per-lane weight check, stream parity, check lane
   * - 0x04
     - max pooling
     - mld_vpu lanes
     - stream parity, check lane
   * - 0x05
     - average pooling
     - mld_vpu lanes
     - stream parity, check lane

Descriptor fields
-----------------

A window descriptor uses the GEMM words for the control flags, formats,
watchdog, addresses and window, and these words for its geometry. Words 1
and 2 (M, N and K) must be zero, and so must every reserved bit.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 22
     - residual add (GEMM, convolution and depthwise convolution)
   * - 22
     - 15:0, 31:16
     - input height ``H``, input width ``W``
   * - 23
     - 15:0, 31:16
     - input channels ``C``, output channels ``CO`` (convolution only, zero otherwise)
   * - 24
     - 3:0, 7:4
     - kernel height ``KH``, kernel width ``KW``
   * - 24
     - 11:8, 15:12
     - stride ``SH``, ``SW``
   * - 24
     - 19:16, 23:20
     - dilation ``DH``, ``DW``
   * - 25
     - 7:0, 15:8, 23:16, 31:24
     - padding top ``PT``, bottom ``PB``, left ``PL``, right ``PR``
   * - 26, 27
     -
     - residual address (word 27 bits 7:0 are bits 39:32)

The A address is the input feature map, the B address the weights and the C
address the output. Convolution weights are
``[ceil(CO/32)][KH][KW][ceil(C/32)][32][32]``, where the first index of the
inner block is the input channel and the second the output channel.
Depthwise weights are ``[ceil(C/32)][KH][KW][32]``. Pooling reads no
weights, and its B address must be zero. The output is
``[ceil(CO/32)][OH][OW][32]`` for convolution and ``[ceil(C/32)][OH][OW][32]``
otherwise, with

``OH = (H + PT + PB - DH*(KH-1) - 1) div SH + 1`` and
``OW = (W + PL + PR - DW*(KW-1) - 1) div SW + 1``.

The parameter block and the residual tensor follow the GEMM rules with
``N = CO`` (or ``C``) and ``M = OH * OW``. The residual tensor has the
layout and format of the output.

Validation
----------

Each rule has its own error code. The codes of the GEMM validator keep their
meaning, and the checks run in the order of this table after the CRC,
opcode, format and flag checks.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Raised when
   * - 0x05
     - ZERO
     - ``H``, ``W`` or ``C`` is zero, or ``CO`` is zero for a convolution
   * - 0x0B
     - KERNEL
     - ``KH`` or ``KW`` is zero, above 7 for a convolution, or above 3 for depthwise convolution and pooling
   * - 0x0C
     - STRIDE
     - ``SH`` or ``SW`` is zero or above 7
   * - 0x0D
     - DILATION
     - ``DH`` or ``DW`` is zero or above 7
   * - 0x0E
     - PADDING
     - a padding is above 7, or ``H + PT + PB < DH*(KH-1) + 1`` (or the same for the width), so that no output pixel remains
   * - 0x06
     - LIMIT
     - ``H`` or ``W`` above 4095, ``C`` above 2048, ``CO`` above the build's N limit, ``OW`` above 256, ``OH * OW`` above 65535, or a convolution's ``K = KH * KW * ceil(C/32) * 32`` above the build's K limit
   * - 0x0F
     - FOOTPRINT
     - the scratchpad regions of the job do not fit its half of the scratchpad even with tiles of one output row
   * - 0x08
     - WINDOW
     - a region the job touches lies partly outside its window

The region extents are the tensor sizes in the layouts above. Pooling must
have the B format equal to the A format, the output format equal to the A
format, and none of the ReLU, clip, dump and residual flags (FORMAT and FLAGS
otherwise).

Convolution as a GEMM
---------------------

Output pixel ``(oy, ox)`` is GEMM row ``m = oy * OW + ox``, and output
channel ``n`` is GEMM column ``n``. The reduction index runs over
``(kh, kw, c)`` with the channel innermost,
``k = ((kh * KW + kw) * ceil(C/32) + c div 32) * 32 + c mod 32``, so one
32-element A row is one channel group at one input pixel and is one
scratchpad read. The A element of row ``m`` and index ``k`` is the input at
``iy = oy*SH - PT + kh*DH`` and ``ix = ox*SW - PL + kw*DW``. It is masked when
``iy`` or ``ix`` lies outside the input or the channel is ``C`` or above.
A masked element contributes no term, exactly like an element past K in a
GEMM, so a padded tap against an infinite weight adds nothing and no padded
element enters a checksum, magnitude or window sum. The accumulation order
is the GEMM order over this ``k``.

A tile holds whole output rows: ``R`` rows, ``M_t = R * OW`` GEMM rows, with
``R`` chosen by the planner. For each M-tile the planner loads the band of
input rows that the tile reads, ``IY0 = oy0*SH - PT`` to
``IY0 + (R-1)*SH + (KH-1)*DH`` clipped to the input, one channel group after
the other. A pass can start as soon as its channel group has arrived. When
every row of a tile lies in the top or bottom padding, the clipped band is
empty, and the planner loads input row 0 of each channel group in its place.
No tap of such a tile reads the band, because every tap is masked.

Depthwise convolution
---------------------

Channel ``c`` of output pixel ``(oy, ox)`` is
``y = sum over taps t`` of ``x(c, iy_t, ix_t) * w(c, t)``, with the taps in
ascending ``t = kh * KW + kw`` and the same masking as a convolution. FP
sums are a chain of fused multiply-adds from +0 with round to nearest even,
INT8 sums wrap modulo 2^32. The raw sum then goes through the GEMM epilogue
with the parameters of its channel group, and through the residual add when
the flag is set.

Each tile is one channel group and ``R`` output rows. After every output row
mld_feed sends check pixels through the same lanes. The identity checked for
every lane ``c`` of row ``oy`` is

``sum over ox of y(c, oy, ox) = sum over t of w(c, t) * S(c, t)``,

where the window sum ``S(c, t)`` is the sum over the row's pixels of the
input at tap ``t``, without masked elements. The left side is formed from
the raw sums before the epilogue. Both sums over ``ox`` keep four partial
sums by ``ox mod 4`` and combine them as ``(S0 + S1) + (S2 + S3)``, as every
other FP running sum in the engine. The right side is the lane's own
multiply-add chain over a window-sum pixel. For FP, a second pixel carries
the absolute window sums ``A(c, t)`` (rounded toward +infinity), and the lane
forms the magnitude ``G = sum over t of |w(c, t)| * A(c, t)``.

.. list-table::
   :header-rows: 1

   * - Format
     - Pass condition
   * - INT8
     - both sides equal modulo 2^32
   * - FP
     - ``|left - right| <= kappa_dw * 2^-24 * G + n_dw * 2^-149`` with ``kappa_dw = 2*T + 2*ceil(OW/4) + 10`` and ``n_dw = T * (2*OW + 2) + OW + 8``, where ``T = KH * KW``

The difference and the threshold are evaluated exactly. An FP check whose
sides or magnitude are NaN or infinite, or whose row read a NaN or an
infinity, is not evaluable and gives a data exception.

mld_vpu checks the lanes of a row one after the other in ascending lane
order, so the row's verdict comes ``DCOLS + 22`` cycles after its last tap.
The check pixels of the next checked row are taken no earlier than
``DCOLS + 8`` cycles after that tap, and a row whose data taps are fewer
waits the difference (doc/vpu.rst, Depthwise checks).

A stuck weight input in one lane corrupts the data pixels and the window-sum
pixel alike, so the identity still holds. Every row therefore also sends a
pixel of ones through every lane, and the lane's result, the sum of its
filter taps in ascending ``t``, must equal the same sum formed outside the
lane from the weights as read (exactly, in FP as a chain of round to nearest
even adds from +0).

Pooling
-------

Max pooling gives the largest valid tap. FP values compare numerically, +0
and -0 compare equal and the earlier tap wins, and a NaN tap gives the
canonical NaN of the output format. Average pooling divides the sum of the
valid taps by their count: INT8 gives the quotient rounded to nearest with
ties to even, FP gives the FP32 sum in ascending ``t`` from +0 multiplied by
the FP32 value of ``1/count`` (both rounded to nearest even) and converted to
the output format with round to nearest even and saturation. A window with no
valid tap gives zero. Pooling outputs are in the input format. The zero
point is not added.

Window stream parity
--------------------

Pooling has no check pixels, and the check lane takes its operands from the
same window stream as the lane it repeats, so a fault on the stream would
reach both alike. Every transfer of the stream therefore carries one parity
bit per lane (``feed_win_par``), the even parity of the lane's
``MLD_WOP_W``-bit operand. mld_feed_win forms it before the stream register,
and mld_vpu forms it again from the operand it takes. The check covers every
transfer of a depthwise or pooling tile, check pixels included, in the
tile's ``NCOLS`` lanes.

A mismatch fails the tile as a located lane fault. ``vpu_tend_lane_ok`` is
cleared, and ``vpu_tend_lane`` gives the lowest mismatching lane of the
first failing transfer unless another check of the run reported a lane
first. The tile-end record waits for the verdict of the tile's last
transfer, so no byte of a failing tile is stored. mld_rcv retries the tile
once, and a second failure ends the engine FATAL with the lane on
``rcv_fatal_lane`` (doc/rcv.rst). The lane is shown in ``FAIL_LANE`` and in
word 3 of the job's status record. An odd number of flipped bits in one
lane operand is detected. An even number in the same operand is not.

Residual add
------------

With the residual flag the epilogue adds the residual element ``r`` of the
same output position, read from the scratchpad through the mld_vpu read
port:

.. list-table::
   :header-rows: 1

   * - Output format
     - Result
   * - INT8
     - step 4 of the requantization becomes ``y = clamp(q + r, -128, 127)``, then ReLU and clip
   * - FP8, BF16
     - ``t + r`` in FP32 with round to nearest even after the bias add, then ReLU and conversion
   * - raw INT32
     - ``acc + r`` modulo 2^32
   * - raw FP32
     - ``acc + r`` in FP32 with round to nearest even

A residual read with an uncorrectable error ends the job with POISON, and no
byte of the tile is stored.
