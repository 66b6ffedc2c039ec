Ingest and calibration
======================

Ingest takes the camera stream one pixel per clock, checks its framing against
the active window, converts each pixel to photoelectrons and writes it to a
free bank of the frame store. It also makes the frame context that travels
with the frame through every later unit.

The unit has three parts. The framing stage decides in the cycle a pixel is
taken what the pixel does: it starts a frame, is written, aborts the frame in
progress or is dropped. The conversion pipeline (``pxt_ingest_convert``)
then calibrates the pixel, and the replacement stage
(``pxt_ingest_replace``) replaces listed bad pixels before the pixel reaches
the frame store. The abort flag travels beside the pixels, so both reach the
frame store in order. The calibration fetch (``pxt_cal_fetch``) is a unit of
its own beside ingest. It reads the offset map, the gain map and the
bad-pixel list from host memory over the AXI4 read channel, one row ahead of
the pixels, and hands ingest the calibration of the next pixel.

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
   * - ``ingest_regs_frame_held``
     - out
     - A ``tuser`` pixel taken while enabled waits to start its frame (part
       of ``STATUS.RING_BUSY``)
   * - ``regs_ingest_live``
     - in
     - Live parameters, of which ingest uses ``cal_enable``, ``cal_offset``
       and ``cal_gain``
   * - ``ingest_regs_frame_start``, ``ingest_regs_frame_set``
     - out
     - One-cycle pulse in the cycle after a frame starts, when its context
       takes the configuration, and the frame's ``ctx.cfg.tmpl_set``
   * - ``cal_ingest_valid``, ``cal_ingest_pix``
     - in
     - Calibration of the next pixel of a frame with maps
       (``pxt_cal_pix_t``), see `Calibration fetch`_
   * - ``ingest_cal_take``
     - out
     - One-cycle pulse when ingest uses the calibration at
       ``cal_ingest_pix``
   * - ``ingest_cal_abort``
     - out
     - One-cycle pulse when a frame with maps is aborted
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
   * - ``ingest_store_cal_error``
     - out
     - One-cycle pulse, with the first pixel written of a row that had a
       calibration read error, that sets ``cal_error`` in the bank state of
       the frame being written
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
output is free or being taken, the frame store has seen the previous start
of frame and, for a frame with calibration maps, row 0 of its calibration is
ready (see `Calibration fetch`_). Because the frame store learns of a start
only when its ``sof`` pixel arrives, a start waits until that pixel has been
written, four cycles after the start for a frame without a bad-pixel list.
This matters only for frames that are aborted within their first pixels. A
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

Each pixel is corrected with an offset (ADU, unsigned 16 bits) and a gain
(unsigned Q4.12). ``CAL_CTRL.MAP_ENABLE`` is sampled in the cycle before a
frame starts. In a frame started with it clear, every pixel uses the global
``CAL_OFFSET`` and ``CAL_GAIN``, sampled when the frame starts. In a frame
started with it set, each pixel takes its own offset and gain from the maps
(see `Calibration maps`_), except in a row with a read error, which uses the
global values.
The result is a signed Q12.4 photoelectron count, so the stored code is
sixteen times the photoelectron value. With ``raw`` the unsigned 16-bit
pixel:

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

The offset and gain enter the pipeline with each pixel, so the map values
take the place of the global values without changing the pipeline.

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
     - Pixel and abort at the frame store port, or at the replacement stage
       in a frame with a bad-pixel list

Calibration maps
----------------

The offset map and the gain map each hold one 16-bit little-endian value per
sensor pixel, in the formats of ``CAL_OFFSET`` and ``CAL_GAIN``. The value
of sensor pixel (sx, sy) lies at byte address

.. code-block:: text

   base + sy * CAL_STRIDE + 2 * sx          (modulo 2^32)

where ``base`` is ``CAL_OFFSET_BASE`` or ``CAL_GAIN_BASE``. Both maps share
the row stride. Bases and stride are multiples of 8 bytes. Pixel (x, y) of
the frame window is sensor pixel (``X0`` + x, ``Y0`` + y), with the origin
taken from the configuration captured for the frame (``ACT_WIN_ORIGIN`` while
the frame runs). The maps must cover every sensor pixel that the window can
reach. No range check is made.

The bad-pixel list is an array of ``CAL_BAD_COUNT`` 32-bit entries at
``CAL_BAD_BASE``, entry k at byte address ``CAL_BAD_BASE + 4k``. An entry
holds the sensor column in bits 15:0 and the sensor row in bits 31:16. The
list must be sorted by row. Within a row the order is free, and a repeated
entry has no further effect. An entry outside the frame window is ignored,
and so is an entry whose row is lower than the row of an earlier entry.

Bad-pixel replacement
---------------------

In a frame started with ``MAP_ENABLE`` set, whose list was not empty when the
fetch prepared the frame, each pixel on the list is replaced after
conversion. Only codes of the same row are used, and a neighbour counts as
good when it is not on the list.

* ``left`` is the converted code of the nearest good pixel to the left, at
  any distance.
* ``right`` is the converted code of the nearest good pixel among the next
  eight pixels to the right (x + 1 to x + 8, within the row).

The replacement code is then:

.. code-block:: text

   both found   (left + right + 1) >>> 1     (signed 17-bit sum, floor)
   left only    left
   right only   right
   neither      the pixel's own converted code

Flagged codes enter the mean at their numeric value (0x7FFF as 32767, 0x8000
as -32768), and a replacement code is flagged only if it equals one of the
two codes. A run of bad pixels therefore takes the same mean throughout its
last eight pixels, and the pixels before those take ``left``. A bad pixel
with no good pixel before it in the row and none within eight to its right
keeps its own code. A row with a read error is not replaced (see `Calibration errors`_).

A replaced pixel is written to the frame store only once the eighth pixel
after it in the same row has been converted, or once the row has ended, so
in a frame with a list every pixel reaches the frame store up to eight pixels
later than it would without one. ``CNT_FLAGGED_PIXELS`` counts the code
written.

An abort ends the row for the replacement, as ``tlast`` does. A listed pixel
ahead of an abort takes ``right`` only from the pixels of its row converted
before the abort, and it is written without waiting for further pixels. The
abort waits behind the pixels ahead of it, which are written first. The pixel
that carries the abort is not part of the row, even when it starts the next
frame (a start in mid-line or a line count abort).

Calibration errors
------------------

A row of a frame has a calibration error when any beat read for it returns a
response other than OKAY. The reads of a row are the bursts of its offset
and gain values, and the list words reached while its entries are gathered.
The entries are gathered in list order: row y takes entries while their row
is at most ``Y0`` + y. A list word with an error is therefore reached in
frame row ``max(0, R - Y0)``, where ``R`` is the highest row of the entries
read without error before it (row 0 if there are none), provided that row
lies in the window.
The two entries of such a word are lost, and gathering goes on with the next
word.

A row with a calibration error uses the global ``CAL_OFFSET`` and
``CAL_GAIN`` sampled at the start of its frame, and its bad pixels are not
replaced. When the first pixel of that row is written, ingest counts the
error in ``CNT_CAL_ERRORS``, sets ``IRQ_STATUS.CAL_ERROR`` and sends an error
event with cause 6 and the frame number. If another error event is raised in
the same cycle, the calibration event follows one cycle later. The frame is
marked with a calibration error: in its context (``status.cal_error``) when
row 0 has the error, and in every case in the bank state of the frame store
when the first pixel of the row is written. The detector passes the mark on,
and the frame's record has status bit 1 set.

A pixel that aborts its frame is not written. When the first pixel of a row
with an error reveals a short line, the row therefore counts no calibration
error, sends no calibration event and leaves no mark in the bank state. The
start pixel that also carries ``tlast`` is the one exception, because it is
written before its frame is aborted (see `Framing`_). An error in row 0 of
such a frame is counted, and its calibration event always leaves before the
short-line event of the same frame, also when the pixel aborts a frame before
it. The events then follow the pixel, which is calibrated and written in its
own cycle and aborts its frame in the next, so the short line is the last
event that you receive for the frame.

Rows read for a frame that never uses them (after an abort, or when row 0 is
read again after a capture) count nothing.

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
the cycle after the last pixel of a frame, the cycle after an abort, or,
while the stream is idle or dropping, the second cycle after the access
phase of the ``COMMIT`` write.
Ingest takes no pixel in the capture cycle.

A ``tuser`` pixel taken while a commit is pending is held. It starts its
frame in the capture cycle (later if it also waits for a bank), and its
context takes the configuration in the cycle after, when the captured set is
active. When the boundary is an abort
by a ``tuser`` pixel, the aborting pixel therefore starts its frame with the
captured set, and ``tready`` is low for that one cycle. A pixel held for a
bank also starts with the captured set if a commit arrives while it waits.

Calibration fetch
-----------------

``pxt_cal_fetch`` prepares one frame row at a time into one of two row
buffers per map (ping-pong), and passes the prepared rows to ingest in order,
one pixel per ``ingest_cal_take``. A row buffer holds a row of both maps
(``pxt_ram_1r1w``, two ``fakeregfile_128x64`` per map) and a bad-pixel mask
of the row, built from the list entries that fall in it. A buffer is free
again as soon as its row has been handed to ingest's side, so the row after
next is read while ingest takes the current row.

.. list-table::
   :header-rows: 1
   :widths: 34 6 60

   * - Signal
     - Dir
     - Description
   * - ``m_axi_ar*``, ``m_axi_r*``
     - out/in
     - AXI4 read channel (see :doc:`interface`, Ports)
   * - ``regs_cal_cfg``
     - in
     - Active configuration (origin, width and height)
   * - ``regs_cal_commit_pending``
     - in
     - A commit waits for a frame boundary
   * - ``ingest_regs_capture``
     - in
     - The shadow set is being captured
   * - ``regs_cal_live``
     - in
     - Live parameters, of which the fetch uses ``cal_enable``
   * - ``regs_cal_offset_base``, ``regs_cal_gain_base``,
       ``regs_cal_stride``, ``regs_cal_bad_base``, ``regs_cal_bad_count``
     - in
     - ``CAL_OFFSET_BASE``, ``CAL_GAIN_BASE``, ``CAL_STRIDE``,
       ``CAL_BAD_BASE`` and ``CAL_BAD_COUNT``
   * - ``cal_ingest_valid``, ``cal_ingest_pix``
     - out
     - Calibration of the next pixel: offset, gain, bad flag, and the row
       and frame marks
   * - ``ingest_cal_take``, ``ingest_cal_abort``
     - in
     - Pixel taken, frame with maps aborted

Preparing a frame
~~~~~~~~~~~~~~~~~

The fetch starts row 0 of the next frame when ``MAP_ENABLE`` is set, no
commit is pending, and it has requested every row of the frame before, which
has started. At that moment it samples the active origin,
width and height and the live ``CAL_*`` map registers, and uses them for
every row of the frame. Row 0 is therefore read with the origin of the set
captured for the frame. A capture drops a prepared frame that has not
started, including reads still under way, and row 0 is read again with the
new origin. The pixel that starts the frame is held, with ``tready`` low,
until the new row 0 is ready. While ``MAP_ENABLE`` is 0 and no frame with
maps is running, the fetch holds nothing prepared. An abort of a frame with
maps drops everything prepared, and the next frame's row 0 is read once the
abort has passed.

A frame starts with maps only when ``MAP_ENABLE`` was set in the cycle
before its start and its row 0 is ready. While ``tready`` waits for calibration, the framing
rules are unchanged.

Memory reads
~~~~~~~~~~~~

Every read is an INCR burst of 8-byte beats on ID 0 (``arsize`` 3,
``arcache`` 0x3, other fields 0), and no burst crosses a 128-byte boundary,
so none exceeds 16 beats or crosses 4 KB. For frame row y the fetch reads the
8-byte words from the one holding sensor pixel (``X0``, ``Y0`` + y) to the one
holding (``X0`` + ``WIDTH`` - 1, ``Y0`` + y), first from the offset map and
then from the gain map, each in ascending bursts that end at a 128-byte
boundary or at the last word. That is ``(X0 mod 4 + WIDTH + 3) / 4`` words
per map, at most 129.

The list is read in ascending bursts from ``CAL_BAD_BASE``, also split at
128-byte boundaries, and never past its last word (``(CAL_BAD_COUNT + 1) /
2`` words). The list reads run ahead of the rows into a buffer of 16 words and
are interleaved with the map bursts. Each frame reads the list from its start.
Reads of the list beyond the frame's last row can happen.

Up to eight bursts are outstanding. Responses must return in order.
``rready`` is high from the fourth cycle after reset. A read beat is used
only while a burst whose address has been accepted still owes beats. Any
other beat, which AXI does not allow, is taken and dropped without being
counted, also while a burst waits for ``arready``.

Rate
~~~~

A row of ``WIDTH`` pixels at one pixel per clock gives the fetch about
``WIDTH`` cycles to read the row after next. At 512 pixels a row needs up to
18 map bursts and one list burst. The fetch is built to keep up with such
rows, without holding ``tready`` after row 0 of the first frame, when the
memory returns one beat per cycle and the first beat of each burst within 150
cycles of its address. No test measures this bound. The slow-memory test of
``make test-top.cal`` readies each burst 120 to 150 cycles after its address
and answers the bursts in order, one beat per cycle, so a burst queued
behind others starts later. A memory that readies every burst 150 cycles
after its address does not meet the bound either, because its queued
bursts then start up to 255 cycles after their addresses, and with some
windows ``tready`` falls for a cycle at the first pixel of a row. A row
with many list entries needs one cycle per entry, entries above the window
cost one cycle each before row 0 of every frame, and narrow windows leave less
time per row, so they hold ``tready`` at lower latencies.

Reset
~~~~~

The AXI4 protocol resets the memory system together with the block, so the
memory must drop the reads it holds when ``rst_n`` is low. A reset drops
every outstanding read and everything prepared, and the fetch holds
``arvalid`` and ``rready`` low until the fourth cycle after it. A read beat
that arrives while no read is outstanding is dropped, so read data of a burst
issued before the reset is never used as long as the memory has dropped it.

Throughput
----------

Ingest takes one pixel per clock with no gaps between lines or frames. It
holds ``tready`` low only in reset and until the pixel port opens after it
(see :doc:`interface`, Reset), in a capture cycle, while a held
start-of-frame pixel waits to start its frame, and in a frame with maps while
the calibration of the next pixel is not ready (see `Rate`_). ``tready``
comes from flops alone.

Events and counters
-------------------

The error event and the counter increments for frames seen, frames accepted
and abort causes are raised one cycle after the pixel that causes them. The
abort cause index is the error code. The short-line event and count of a
start pixel that carries ``tlast`` are raised two cycles after the pixel
starts its frame, or three when they wait behind a delayed calibration event
of the same pixel.
The flagged pixel increment comes with the written pixel. The calibration
error increment is raised one cycle after the first pixel of the row,
together with its event unless that event is delayed by another one.

``ingest_regs_frame_start`` lets the registers count the frames in flight per
template set. It is raised in the cycle after the start, and
``ingest_regs_frame_set`` then equals the ``tmpl_set`` of the frame's
context.
