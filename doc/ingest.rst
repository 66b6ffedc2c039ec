Ingest and calibration
======================

Ingest takes the camera stream one pixel per clock, checks its framing against
the active window, converts each pixel to photoelectrons and writes it to a
free bank of the frame store. It also makes the frame context that travels
with the frame through every later unit.

The unit has two parts. The framing stage decides in the cycle a pixel is
taken what the pixel does: it starts a frame, is written, aborts the frame in
progress or is dropped. The conversion pipeline (``pxt_ingest_convert``)
then calibrates the pixel and writes it to the frame store four cycles later,
with the abort flag travelling beside it so that both reach the frame store
in order.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 6 60

   * - Signal
     - Dir
     - Description
   * - ``s_axis_pix_tvalid``, ``tready``, ``tdata``, ``tuser``, ``tlast``
     - in/out
     - Pixel stream (see :doc:`interface`, Pixel stream)
   * - ``regs_ingest_enable``
     - in
     - ``CTRL.ENABLE``
   * - ``regs_ingest_cfg``
     - in
     - Active configuration
   * - ``regs_ingest_commit_pending``
     - in
     - A commit waits for a frame boundary
   * - ``ingest_regs_capture``
     - out
     - One-cycle request to copy the shadow set into the active set
   * - ``ingest_regs_frame_active``
     - out
     - A frame is being received (``STATUS.FRAME_ACTIVE``)
   * - ``regs_ingest_live``
     - in
     - Live parameters, of which ingest uses ``cal_offset`` and ``cal_gain``
   * - ``store_ingest_bank_free``, ``store_ingest_bank``
     - in
     - Whether the bank that the next frame takes is free, and its number
   * - ``ingest_store_wr_valid``, ``ingest_store_wr``
     - out
     - One calibrated pixel a cycle with ``sof``, ``eol``, ``eof``, ``x``
       and ``y``, never stalled
   * - ``ingest_store_width``, ``ingest_store_height``
     - out
     - Window of the frame, valid with the ``sof`` pixel
   * - ``ingest_store_abort``
     - out
     - One-cycle pulse that aborts the frame being written
   * - ``ingest_det_ctx_valid``, ``ready``, ``ctx``
     - out/in
     - One frame context per start of frame
   * - ``ingest_count_*``
     - out
     - One-cycle counter increments
   * - ``ingest_result_err_valid``, ``code``, ``frame``
     - out
     - One-cycle error event, never stalled

Framing
-------

At each pixel taken with ``tuser`` while the block is enabled, ingest gives the
frame the next frame number (0 after reset, then counting every start of
frame, whether the frame completes or not) and the active configuration.
The frame context (frame number, bank, configuration, status 0) goes to the
detector two cycles later, before the first pixel of the frame reaches the
frame store.

A frame can start only when the frame store shows a free bank, the context
output is free or being taken, and the frame store has seen the previous start
of frame. Because the frame store learns of a start only when its ``sof``
pixel arrives, a start waits until four cycles after the previous one. This
matters only for frames that are aborted within their first four pixels. A
``tuser`` pixel that cannot start at once is taken and held, and ``tready``
stays low until the held pixel starts its frame. Note that the held pixel
has already been accepted on the stream when ``tready`` falls.

Pixels are then expected in raster order, ``WIDTH`` pixels a line with
``tlast`` on the last, for ``HEIGHT`` lines. A malformed frame is aborted at
the pixel that reveals it, and that pixel is not written. The causes are
listed in :doc:`interface` (Pixel stream). After an abort for a short line or
a long line, ingest drops every pixel up to the next ``tuser``. A start in
mid-line or a line count abort starts a new frame with its own pixel. A
missing start is counted once, at its first pixel, and the pixels that follow
are dropped up to the next ``tuser``.

A pixel that carries both ``tuser`` and ``tlast`` starts its frame and is
also a short line of that frame. Its ``sof`` pixel is written so that the
frame store opens the bank, and the abort follows in the next cycle.

Every abort and every missing start sends an error event with its cause and
the frame number of the aborted frame (for a missing start, the number that
the next frame will take), and sets ``IRQ_STATUS.MALFORMED``.

Enable
~~~~~~

``CTRL.ENABLE`` is sampled when a ``tuser`` pixel is taken. A ``tuser`` pixel
taken while the block is disabled is dropped without a frame number, and so is
every pixel that follows until a ``tuser`` pixel arrives while the block is
enabled. Setting ``ENABLE`` in the middle of a camera frame therefore waits for
the next start of frame and raises no missing start. A frame that started
while enabled is received to its end, and its aborts are counted, even if
``ENABLE`` is cleared meanwhile.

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
in ``CNT_FLAGGED_PIXELS`` for every pixel written to the frame store,
including pixels of a frame that is aborted later. Later units use them at
their numeric value (the detector) or exclude them (the template matcher and
fitter).

The offset and gain enter the pipeline with each pixel, so a per-pixel map
can replace the global values without changing the pipeline.

.. list-table:: Conversion pipeline
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Work
   * - 0
     - Framing decision, offset and gain chosen for the pixel
   * - 1
     - Offset subtracted
   * - 2
     - 17 x 17-bit signed multiply
   * - 3
     - Rounding and saturation
   * - 4
     - Pixel and abort at the frame store port

Frame store
-----------

Ingest writes one pixel a cycle and never waits for the frame store. The
frame store must follow these rules.

* A ``sof`` pixel is written only while ``store_ingest_bank_free`` is high,
  and it takes the bank shown by ``store_ingest_bank``. The frame store must
  show the effect of that start on both signals from the next cycle on.
* ``ingest_store_abort`` aborts the frame opened by the last ``sof`` pixel
  written before its cycle. A ``sof`` pixel in the same cycle opens the next
  frame, which is not aborted. This happens when a ``tuser`` pixel aborts a
  frame and starts its own at once.
* After an abort no pixel of that frame is written.

Frame boundary and commit
-------------------------

Ingest decides the frame boundaries at which a pending commit is captured (see
:doc:`interface`, Configuration and commit). The capture request is raised
in the first cycle in which no frame is in progress and a commit is pending:
the cycle after the last pixel of a frame, the cycle after an abort, or the
cycle after the commit became pending while the stream is idle or dropping.
Ingest takes no pixel in the capture cycle.

A ``tuser`` pixel taken while a commit is pending is held. It starts its
frame in the capture cycle (later if it also waits for a bank), and its
context takes the configuration in the cycle after, when the captured set is
active. When the boundary is an abort
by a ``tuser`` pixel, the aborting pixel therefore starts its frame with the
captured set, and ``tready`` is low for that one cycle. A pixel held for a
bank also starts with the captured set if a commit arrives while it waits.

Throughput
----------

Ingest takes one pixel per clock with no gaps between lines or frames. It
holds ``tready`` low only in reset and until the pixel port opens after it
(see :doc:`interface`, Reset), in a capture cycle, and while a held
start-of-frame pixel waits to start its frame. ``tready`` comes from flops
alone.

Events and counters
-------------------

The error event and the counter increments for frames seen, frames accepted
and abort causes are raised one cycle after the pixel that causes them. The
abort cause index is the error code. The flagged pixel increment comes with
the written pixel.
