Frame store
===========

The frame store (``pxt_frame_store``) holds the calibrated pixels of the
frames in flight. Ingest writes one frame into a bank while three readers
read segments of the same frame or of the previous one: the detector, the
template matcher and the state discriminator. There are two banks, used in
strict alternation, and a bank is reused only after all three readers have
released it.

Each bank is built from 16 single-port macros of 2,048 words by 32 bits
(``pxt_ram_sp``, one ``fakeram7_2048x39`` each). A word holds two adjacent
pixels, with the even pixel in bits 15:0. Pixel (x, y) of a bank lies in word
column c = x / 2, in macro c mod 16, at address y * 16 + c / 16. Any 16
adjacent words of a row are therefore spread over the 16 macros, so a read of
32 adjacent pixels starting at an even x takes one cycle, aligned or not.

Ports
-----

All ports are in the ``clk`` domain. ``rst_n`` is the active-low asynchronous
reset. The types come from ``pxt_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``store_ingest_bank_free``
     - out
     - ``logic``
     - The next bank in turn is free
   * - ``store_ingest_bank``
     - out
     - ``logic [BankW-1:0]``
     - The next bank in turn
   * - ``ingest_store_wr_valid``
     - in
     - ``logic``
     - A pixel beat is present (there is no ready)
   * - ``ingest_store_wr``
     - in
     - ``pxt_pix_wr_t``
     - Beat flags (sof, eol, eof), position and pixel
   * - ``ingest_store_width``
     - in
     - ``logic [WidthW-1:0]``
     - Window width, 1 to 512, valid with the sof beat
   * - ``ingest_store_height``
     - in
     - ``logic [HeightW-1:0]``
     - Window height, 1 to 128, valid with the sof beat
   * - ``ingest_store_abort``
     - in
     - ``logic``
     - One-cycle pulse that aborts the frame being written
   * - ``ingest_store_cal_error``
     - in
     - ``logic``
     - One-cycle pulse that marks the frame of a written pixel with a
       calibration error (see ``cal_error`` below)
   * - ``det_store_req_valid``, ``det_store_req_ready``
     - in, out
     - ``logic``
     - Detector request handshake
   * - ``det_store_req``
     - in
     - ``pxt_seg_req_t``
     - Detector request
   * - ``store_det_resp_valid``
     - out
     - ``logic``
     - Detector response present (there is no ready)
   * - ``store_det_resp``
     - out
     - ``pxt_seg_resp_t``
     - Detector response
   * - ``det_store_release``, ``det_store_release_bank``
     - in
     - ``logic``, ``logic [BankW-1:0]``
     - The detector is done with a bank
   * - ``match_store_*``, ``store_match_*``
     - in, out
     - as above
     - Matcher port, the same as the detector port
   * - ``state_store_*``, ``store_state_*``
     - in, out
     - as above
     - State discriminator port, the same as the detector port
   * - ``store_all_bank_state``
     - out
     - ``pxt_bank_state_t [NumBanks-1:0]``
     - State of each bank

Writing a frame
---------------

A bank is offered for the next frame while ``store_ingest_bank_free`` is
high, and ``store_ingest_bank`` names it. Ingest must send a sof beat only
then. The sof beat allocates that bank (it becomes busy in the next cycle)
and latches the window width and height for it. Banks are handed out as
0, 1, 0, 1 and so on, also after an abort, so frames leave in order.

The writer collects the beats of a row in a 32-pixel segment register. When
the beat at x mod 32 = 31 or the eol beat arrives, it writes the whole segment
to the 16 macros of the bank in one cycle. A segment cut short by the end of
the line leaves its upper lanes undefined, which does no harm because they
lie outside the window. Beats arrive at most one a clock, so a write takes the
bank from the readers for one cycle per segment.

Bank state
----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``busy``
     - The bank is allocated to a frame and not yet released by all three
       readers
   * - ``complete``
     - The last segment write of the eof beat has happened, or the frame was aborted
   * - ``aborted``
     - The frame was aborted
   * - ``cal_error``
     - Ingest reported a calibration read error for a pixel of the frame
       (``ingest_store_cal_error``, a pulse with a written pixel that belongs
       to the frame opened by the last ``sof`` pixel written in or before its
       cycle)
   * - ``rows``
     - Number of complete rows in the macros (the watermark)

A row counts in ``rows`` once its last segment write has happened, which is
three cycles after its eol beat. ``rows`` never decreases within a frame. All
fields clear when the bank is freed.

Reading
-------

A request (``pxt_seg_req_t``) names a bank, a signed row and a signed, even x.
The response (``pxt_seg_resp_t``) carries the 32 pixels from x to x + 31 of
that row.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``pix[i]``
     - Pixel (x + i, row), or zero when the lane is invalid
   * - ``pix_valid[i]``
     - Set when 0 <= x + i < width, 0 <= row < height and the bank is not aborted
   * - ``aborted``
     - Set for a read of an aborted bank, whose lanes are then all invalid

The response arrives exactly four cycles after the request is accepted. If
``det_store_req_valid`` and ``det_store_req_ready`` are both high in cycle t,
``store_det_resp_valid`` is high in cycle t + 4. Responses have no ready, so
your reader must always be able to take them, for example by limiting its own
count of outstanding requests. The three ports are independent and each
returns its responses in request order.

A request for row r inside the window (0 <= r < height) is held, with ready
low, until ``rows`` > r or the bank is complete or aborted. A request for a row
outside the window needs no data and is accepted in the cycle it is presented.
So is every request for an aborted bank.

Reads that need data compete for the bank. In each cycle and bank the write
goes first, then the detector, then the matcher and last the state
discriminator. Reads of the two banks go ahead in the same cycle. The ready
of a port depends on its own request through one compare only. The matcher
ready also depends on the detector request, and the state ready on both.
Because the state port has the lowest priority, its reads wait while the
detector or the matcher reads the same bank every cycle.

Your reader must follow these rules, which the bound checker enforces:

* Hold the request valid and unchanged until it is accepted.
* Use an even x.
* A request for a bank that is not allocated yet is held until the sof beat
  of its frame allocates the bank, so a reader may start as soon as it has
  the frame's context.
* Release a bank once, after your last request for its frame, and only after
  it is complete.

Releasing a bank
----------------

Each reader releases a bank with a one-cycle pulse on its release port
(``det_store_release``, ``match_store_release`` or ``state_store_release``)
and the bank number. The releases may come in any order, and two or three
of them in the same cycle. The bank is free in the cycle after the last
one, so ingest cannot start a frame in a bank that any reader still holds. You can release a bank as soon as your
last request for it has been accepted, because responses in flight are not
affected.

Aborting a frame
----------------

An ``ingest_store_abort`` pulse aborts the frame being written, unless it is
already complete. From the next cycle the bank shows ``aborted`` and
``complete``, no further writes go to it and ``rows`` keeps its value. Every
held request for the bank is then accepted at once, and it and every later
request return all lanes invalid with ``aborted`` set. A request accepted in
the cycle of the pulse itself is served normally. The bank stays busy until
all three readers have released it.

A sof beat may follow in the cycle right after the abort. It allocates the
next bank in turn, if that bank is free.

Reset
-----

Reset frees both banks and clears their state. No request is accepted while
``rst_n`` is low, because no bank is busy. A request raised in the first cycle
after reset is held until its bank is allocated.

Timing
------

The unit runs at 333 MHz. Every macro output is registered before use, and the
rotation of an unaligned read has a stage of its own.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Work
   * - t
     - Request accepted, watermark and bank checked
   * - t + 1
     - Macro read, with each macro at the address of its own segment column, and
       the lane mask computed from the window
   * - t + 2
     - Macro outputs registered
   * - t + 3
     - Words rotated by (x / 2) mod 16, invalid lanes cleared
   * - t + 4
     - Response valid

Verification
------------

The unit test in ``dv/units/store`` (``make test-store``) drives all three
read ports with cocotb and checks every response, the priority between the
ports and every release against a Python model of the rules above. The
checker ``pxt_frame_store_chk`` is bound to the unit and also checks that a
bank is written only by the frame it is allocated to, that the watermark
never goes back within a frame, that two accesses never meet in one bank and
cycle, and that no frame is started in a bank that a reader still holds. A
reader holds a bank from its first accepted request until its release. The
same properties are proved on the unit's control in
``dv/formal/pxt_frame_store_prop.sv`` (``make formal``), with the readers
assumed to follow the rules of `Reading`_.
