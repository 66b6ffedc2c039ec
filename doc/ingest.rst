Ingest and calibration
======================

Ingest takes the camera stream one pixel per clock, checks its framing against
the active window, converts each pixel to photoelectrons and writes it to a
free bank of the frame store. It also makes the frame context that travels
with the frame through every later unit.

Framing
-------

At each pixel taken with ``tuser`` while the block is enabled, ingest gives the
frame the next frame number (0 after reset, then counting every start of
frame seen, whether the frame completes or not) and the active configuration.
It waits with ``tready`` low until the frame store has a free bank. The frame
context (frame number, bank, configuration, status) goes to the detector at
that moment.

Pixels are then expected in raster order, ``WIDTH`` pixels a line with
``tlast`` on the last, for ``HEIGHT`` lines. A malformed frame is aborted at
the pixel that reveals it. The abort reaches the frame store in the same
cycle as that pixel would have been written, the frame store marks the bank
aborted, and later units drop the frame. The causes are listed in
:doc:`interface` (Pixel stream). After an abort for a short line or a long
line, ingest drops every pixel up to the next ``tuser``. A start in mid-line
or a line count abort starts a new frame with its own pixel. A missing start
is counted once, at its first pixel, and the pixels that follow are dropped
up to the next ``tuser``.

Every abort and every missing start sends an error event with its cause, the
frame number of the aborted frame (for a missing start, the number that the
next frame will take) and sets ``IRQ_STATUS.MALFORMED``.

Conversion
----------

Each pixel is corrected with an offset and a gain. Until the calibration maps
are built these are the global ``CAL_OFFSET`` (ADU, unsigned 16 bits) and
``CAL_GAIN`` (unsigned Q4.12), sampled at the start of each frame. The result
is a signed Q12.4 photoelectron count, so the stored code is sixteen times the
photoelectron value. With ``raw`` the unsigned 16-bit pixel:

.. code-block:: text

   diff = raw - offset                      (signed 17 bits)
   prod = diff * gain                       (signed 33 bits)
   q    = (prod + 128) >>> 8                (arithmetic shift, floor)
   code = 0x7FFF  if raw == 0xFFFF or q > 32766
          0x8000  if q < -32767
          q       otherwise

The code 0x7FFF means saturated high and 0x8000 clipped low, so every normal
pixel lies in -32767 to 32766. Both codes are flagged pixels and are counted
in ``CNT_FLAGGED_PIXELS`` for every pixel written to the frame store. Later
units use them at their numeric value (the detector) or exclude them (the
template matcher and fitter).

Frame boundary and commit
-------------------------

Ingest decides the frame boundaries at which a pending commit is captured (see
:doc:`interface`, Configuration and commit). When a commit is pending and a
boundary is reached, ingest raises a one-cycle capture request to the
registers and takes no pixel in that cycle. When the boundary is an abort by
a ``tuser`` pixel, that pixel is held and starts its frame in the next cycle,
with the captured set.

Throughput
----------

Ingest takes one pixel per clock with no gaps between lines or frames. It
holds ``tready`` low only in reset, in a capture cycle, and at a start of
frame while no bank is free.
