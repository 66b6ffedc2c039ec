Background and detector
=======================

The detector reads each frame from its bank behind the row watermark at two
pixels per clock, subtracts a box background, applies a separable 7-tap
Gaussian matched filter, keeps local maxima above a threshold and emits them
as candidates in raster order.

Arithmetic
----------

``W`` and ``H`` are the frame window size. ``p(x, y)`` is the stored pixel
taken as a signed 16-bit integer. The saturation codes 0x7FFF and 0x8000 are
used at their numeric values (32767 and -32768), so a saturated ion is still
detected. Edges are replicated, ``P(x, y) = p(clamp(x, 0, W-1), clamp(y, 0,
H-1))``. ``>>>`` is an arithmetic shift (floor) and ``sat16`` clamps to
-32768 to 32767.

1. Box background of odd width ``B`` (``DET_BOX``, 3 to 15), ``r = (B-1)/2``:

   .. code-block:: text

      S(x, y)  = sum of P(x+dx, y+dy) over dx, dy = -r..r
      bg(x, y) = sat16((S(x, y) * R_B + 32768) >>> 16)

   ``R_B = round(65536 / B^2)`` is 7282, 2621, 1337, 809, 542, 388 and 291
   for ``B`` = 3, 5, 7, 9, 11, 13 and 15. A box width register value outside
   that set is treated as 15 if it is above 15 and as 3 if it is below 3, and
   an even value is treated as the next lower odd value (4 is used as 3, 14
   as 13). The registers also refuse such writes.

2. Background-subtracted image, ``d(x, y) = sat16(p(x, y) - bg(x, y))``
   inside the window, with ``D`` its edge-replicated extension.

3. Gaussian matched filter with the unsigned 8-bit taps ``g0`` (centre) to
   ``g3`` of ``DET_TAPS``:

   .. code-block:: text

      h(x, y) = (sum over k = -3..3 of g|k| * D(x+k, y) + 128) >>> 8
      f(x, y) = (sum over k = -3..3 of g|k| * h(x, clamp(y+k, 0, H-1)) + 128) >>> 8

   ``h`` fits in 19 bits and ``f`` in 24 bits, signed, with no saturation.

4. Non-maximum suppression and threshold. ``(x, y)`` is a candidate when
   ``f(x, y) > T`` (``DET_THRESHOLD``, signed 24 bits) and, for each of its
   eight neighbours ``n`` inside the window, ``f(x, y) > f(n)`` when ``n``
   comes earlier in raster order and ``f(x, y) >= f(n)`` otherwise.
   Neighbours outside the window are ignored. Of two adjacent equal maxima
   only the first in raster order is a candidate.

5. A candidate carries ``x``, ``y``, ``peak = f(x, y)`` and ``background =
   bg(x, y)``. At most 128 candidates are emitted per frame. Later ones are
   dropped, the frame's status gets the candidate overflow bit, and
   ``CNT_CAND_OVERFLOW`` rises once for the frame unless the frame is aborted.

The box width, taps and threshold are sampled when the detector starts a
frame.

Operation
---------

The detector takes one frame at a time. When a frame context is offered and
the candidate buffer has a free slot, it pops the context, samples the box
width, taps and threshold, emits the SOF beat and starts reading the frame's
bank.

The frame is processed in passes of ``ceil(W/2)`` cycles, one pair of
adjacent pixels a cycle. Every pass reads its rows in 32-pixel segments, and
each segment read waits in the frame store until the watermark has passed its
row. The passes of a frame with box radius ``r`` are:

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Pass
     - Count
     - Work
   * - Prologue
     - ``r``
     - Starts the column sums with ``(r+1) * p(x, 0)`` and adds rows 1 to
       ``r-1``, clamped to the window
   * - Main, row ``y``
     - ``H``
     - Adds the entering row ``y+r`` and, from ``y = 1``, subtracts the leaving
       row ``y-r-1`` (both clamped), then computes ``bg``, ``d`` and ``h`` of
       row ``y`` and ``f`` of row ``y-3``
   * - Gaussian flush
     - 3
     - Computes ``f`` of the last three rows from the stored ``h`` rows, and
       in the last of them decides the last row as well

The last pass decides row ``H-2`` with ``f`` of row ``H-1`` as the row below,
and row ``H-1`` from the same window. The candidates of row ``H-1`` wait in a
queue until the pass is over and then follow at one a cycle, so the output
stays in raster order.

A frame therefore takes ``(H + r + 3) * ceil(W/2)`` cycles once its rows are
present, plus a pipeline latency of about 50 cycles. With ``B = 15`` that is
``(H + 10) * W/2``. When the frame is written while it is read, the last
``r + 4`` passes depend on the last row, so the EOF beat follows the last
pixel by ``(r + 4) * ceil(W/2)`` cycles plus the latency. Candidates on the
last row add 4 cycles plus one cycle each. Passes of a row shorter than 12
pixels are spread to at least 6 cycles each, so that a line buffer address is
never read before its previous write has landed.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 35 20 45

   * - Buffer
     - Size
     - Contents
   * - Segment buffer (flops)
     - 6 x 32 pixels
     - Two sets of entering, centre and leaving segments
   * - Column sums (``pxt_ram_1r1w``)
     - 256 x 40 bits
     - Vertical box sums ``V(x, y)``, 20 bits a pixel
   * - Gaussian line buffers (``pxt_ram_1r1w``)
     - 6 x 256 x 70 bits
     - ``h`` (19 bits) and ``bg`` (16 bits) of the last six rows
   * - NMS line buffers (``pxt_ram_1r1w``)
     - 2 x 256 x 80 bits
     - ``f`` (24 bits) and ``bg`` of the last two rows
   * - Last-row queue (``pxt_ram_1r1w``)
     - 128 x 56 bits
     - Candidates of row ``H-1`` while row ``H-2`` is decided
   * - Candidate buffer (``pxt_ram_1r1w``)
     - 256 x 56 bits
     - Two frames of 128 ``pxt_cand_t``

The background of each pixel travels with ``h`` and ``f`` through the line
buffers, so that a candidate can carry ``bg`` of its own row four passes
after it was computed.

The detector counts its own read requests and issues one only while fewer
than six segments are requested or buffered, so every response finds a place.

Ports
-----

All ports are in the ``clk`` domain and the types come from ``pxt_pkg``.
``rst_n`` is the active-low asynchronous reset.

.. list-table::
   :header-rows: 1
   :widths: 32 8 22 38

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``ingest_det_ctx_valid``, ``ingest_det_ctx_ready``
     - in, out
     - ``logic``
     - Frame context handshake. Ready does not depend on valid.
   * - ``ingest_det_ctx``
     - in
     - ``pxt_frame_ctx_t``
     - Context of the next frame, with its bank and window
   * - ``regs_det_live``
     - in
     - ``pxt_live_t``
     - ``box_width``, ``gauss_tap`` and ``det_threshold`` are sampled at the
       start of a frame
   * - ``det_store_req_valid``, ``det_store_req_ready``
     - out, in
     - ``logic``
     - Segment read handshake
   * - ``det_store_req``
     - out
     - ``pxt_seg_req_t``
     - Bank, row and x of a 32-pixel segment (x is a multiple of 32)
   * - ``store_det_resp_valid``
     - in
     - ``logic``
     - Response present, in request order, with no ready
   * - ``store_det_resp``
     - in
     - ``pxt_seg_resp_t``
     - Pixels, lane valid bits and aborted flag
   * - ``store_det_bank_state``
     - in
     - ``pxt_bank_state_t [NumBanks-1:0]``
     - The detector watches ``aborted``, ``complete`` and ``cal_error`` of
       its bank
   * - ``det_store_release``, ``det_store_release_bank``
     - out
     - ``logic``, ``logic [BankW-1:0]``
     - One-cycle pulse when the detector is done with a bank
   * - ``det_match_valid``, ``det_match_ready``
     - out, in
     - ``logic``
     - Candidate stream handshake. Valid and the beat hold until ready.
   * - ``det_match_beat``
     - out
     - ``pxt_cand_beat_t``
     - SOF, candidate or EOF beat
   * - ``det_count_cand_overflow``
     - out
     - ``logic``
     - One-cycle pulse when the EOF beat of a frame that dropped
       candidates is sent, unless the frame was aborted

Candidate stream
----------------

Every frame gives one SOF beat, its candidates in raster order and one EOF
beat. The SOF beat carries the context as received. On candidate beats the
context field holds the frame's context and can be ignored. The EOF beat
carries the context with these status bits ORed in:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Status bit
     - Set when
   * - ``cand_overflow``
     - More than 128 candidates were found
   * - ``cal_error``
     - The bank state showed ``cal_error`` while the frame was read
   * - ``aborted``
     - The frame was aborted

The candidate buffer holds two frames, so the detector can start the next
frame while you are still taking the candidates of the last one. A frame
starts only once the slot of the frame before the last has sent its EOF beat.

Bank release and aborts
-----------------------

The detector releases a bank once per frame, after all its reads have been
answered and the bank shows ``complete``. It then no longer looks at the bank,
so the release comes well before the EOF beat.

A frame is aborted when its bank shows ``aborted`` or a response arrives with
``aborted`` set, before the release. The detector then stops issuing reads,
clears its datapath, waits for the responses in flight, releases the bank and
sends the EOF beat with ``aborted`` set. Candidates that have not been sent
by then are dropped, so the candidates of an aborted frame are a prefix of
those of the complete frame. The next frame starts normally.

Nothing is accepted while ``rst_n`` is low or in the first cycle after it
rises.

Timing
------

The unit runs at 333 MHz. Each RAM output is registered before use. Both
multiplications have stages of their own: the product with ``R_B`` is formed
from two partial products of the box sum with 6 and 7 bits of ``R_B``, and
the tap products are taken after the symmetric taps have been added. Adder
trees take at most two levels a stage, and the neighbour compares of the
suppression are registered before they are combined.

The figures below were measured with ``make test-detect.unit`` (test
``test_cycle_count``), with a frame store read latency of 4 cycles and the
output always ready. The delay runs from the cycle the last row of the frame
is complete to the EOF beat, with the frame written at one pixel a clock.

.. list-table::
   :header-rows: 1
   :widths: 20 10 25 25 20

   * - Window
     - ``B``
     - EOF delay (cycles)
     - As ``(r + 4) * W/2 +``
     - Last-row candidates
   * - 64 x 16
     - 3
     - 209
     - 49
     - 0
   * - 64 x 16
     - 15
     - 401
     - 49
     - 0
   * - 128 x 16
     - 3
     - 369
     - 49
     - 0
   * - 128 x 16
     - 15
     - 758
     - 54
     - 1
   * - 128 x 16
     - 15
     - 779
     - 75
     - 22
   * - 512 x 16
     - 3
     - 1,329
     - 49
     - 0
   * - 512 x 16
     - 15
     - 2,870
     - 54
     - 1

With ``B = 15`` the delay is therefore ``11 * W/2`` plus 49 cycles when the
last row has no candidates. The test fails
above ``(r + 4) * ceil(W/2) + 64`` plus the last-row candidates. A 512 x 64
frame with ``B = 15`` whose rows are all present takes 18,996 cycles from its
start to the EOF beat, which is ``(H + 10) * W/2 + 52``.

Verification
------------

The unit test in ``dv/units/detect`` drives the detector with cocotb. A
Python model written from the arithmetic above gives the expected candidates,
and a frame-store stand-in answers reads with the watermark rule and can
abort a bank. The candidate lists must match bit for bit in these cases:

* spots of width 1.2 to 2.0 pixels on a Poisson sky
* ions on the window edges, saturated ions, close pairs and exact ties
* candidates on the last row, with vertical ties and more than 128 of them
* box widths 3 to 15 and out-of-range register values
* a frame with more than 128 candidates
* aborts followed by normal frames
* back-to-back frames in alternating banks
* random output backpressure
* windows from 1x1 to 512x64

The checker ``pxt_detector_chk`` is bound to the unit. It checks that the
output beat and the read request hold until taken, that reads in flight never
exceed the segment buffer, that each frame has one SOF, at most 128
candidates in raster order and one EOF, and that each frame releases its bank
once.
