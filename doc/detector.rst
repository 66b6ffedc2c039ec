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
   for ``B`` = 3, 5, 7, 9, 11, 13 and 15.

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
   ``CNT_CAND_OVERFLOW`` rises once for the frame.

The box width, taps and threshold are sampled when the detector starts a
frame.
