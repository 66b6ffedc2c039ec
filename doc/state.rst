State discriminator
===================

The state discriminator (``pxt_state``) reads out the qubit state of every
tracked ion in every frame. A bright ion scatters light and a dark ion does
not, so the discriminator sums the photoelectrons in a small square aperture
at each track's predicted position and calls the ion bright when the sum
reaches a threshold between two levels that it keeps per track. The levels
follow the counts, so the threshold adapts to slow drifts of the laser power
and of the background. You get the result twice: as a state report on the
result stream within a few hundred cycles of the frame's last pixel, and in
the frame's record.

Dark ions are not detected, so the discriminator does not work from the
candidates of the frame. It works from the tracks. For frame N it uses the
track table as it stands after the last tracked frame before N, which is
exactly the set of tracks that the record of that frame lists. A dark ion
keeps its track by coasting (see :doc:`tracking`, where the coast limit is
set per species and a coasting track stands still).

Everything in this chapter is bit exact. If you model it as written, your
model gives the same report events, record fields and levels as the block.

Operation
---------

Discrimination is enabled per species with ``STATE_ENABLE``. The species of
a track for discrimination is its confirmed species when the permutation
search has confirmed one for its site (linear) or track (2D), and otherwise
the species of the track (that of its last ion). A track whose species is
not enabled is not discriminated: no pixel is read for it and it reports no
state.

For frame N the discriminator takes the tracks of the last job that the
track table sent before N (see `Track table interface`_). Let ``T`` be the
number of sites in that job. ``T`` is 0 when no frame has been tracked since
reset, and also when frame N's ``MODE`` or ``ION_COUNT`` differs from that
of the job's frame or the job has ``clear_next`` set (its frame declared a
rotation lost), because the track table will then clear its tracks on
frame N. Track ``t`` of frame N (``t < T``) is site ``t`` of the job, which
is entry ``t`` of the record of the job's frame.

In rotating mode (frame N's ``MODE`` is 2) the job's predictions are made
for one turn of the crystal, so they fit frame N only when the job is that
of frame N - 1. When the job's frame number is not N - 1 (modulo 2^32),
because a frame between them was aborted, no track of frame N is
discriminated: no pixel is read, no level moves, the state fields of the
record are 0 and the state report marks no track discriminated. The
tracks, their levels and ``T`` are otherwise handled as for any frame. See
:doc:`tracking`, Rotating mode.

Aperture
~~~~~~~~

Each species has an aperture side ``A`` (odd, 1 to 9) and ``h = (A - 1) /
2``. The aperture of track ``t`` is centred on its rounded prediction,
corrected for a move of the frame window:

.. code-block:: text

   dx0 = X0(frame N) - X0(job frame)      signed, exact
   dy0 = Y0(frame N) - Y0(job frame)
   cx  = ((pred_x + 128) >>> 8) - dx0
   cy  = ((pred_y + 128) >>> 8) - dy0

``pred_x`` and ``pred_y`` are the job's predictions in signed Q11.8 window
coordinates, and ``>>>`` is an arithmetic shift. The aperture holds pixels
``(x, y)`` with ``cx - h <= x <= cx + h`` and ``cy - h <= y <= cy + h``.

The count ``C`` is the sum of the pixel codes (signed Q12.4 photoelectrons
as the frame store holds them) of the aperture pixels inside the frame window
``0 <= x < WIDTH``, ``0 <= y < HEIGHT``. The sum is formed exactly and then
saturated to signed 20 bits (Q15.4). The aperture is *clipped* when any of
its pixels lies outside the window, and *saturated* when any pixel inside
the window holds 0x7FFF or 0x8000. Saturation codes are summed at their
value (32,767 and -32,768).

Threshold and levels
~~~~~~~~~~~~~~~~~~~~

Each track holds a dark level ``D`` and a bright level ``B``, signed 20-bit
Q15.4. With the species' weight ``w`` (``STATE_WEIGHT``, unsigned Q0.8), rate
``k`` (``STATE_RATE``, 0 to 15) and band ``LO`` to ``HI`` (``STATE_BAND``,
unsigned Q12.4), a discriminated track is classified and its levels updated
as follows. All intermediate values are exact.

.. code-block:: text

   thr    = D + ((w * (B - D)) >>> 8)
   bright = C >= thr

   if k == 0 or clipped or saturated:
       D', B' = D, B                      (levels hold)
   else:
       if bright: B1 = B + ((C - B) >>> k), D1 = D
       else:      D1 = D + ((C - D) >>> k), B1 = B
       if   B1 - D1 > HI: move the other level so that B1 - D1 = HI
       elif B1 - D1 < LO: move the other level so that B1 - D1 = LO
       D', B' = sat20(D1), sat20(B1)

"The other level" is ``D1`` when the track was bright and ``B1`` when it was
dark. A clipped or saturated count is classified and reported but never
moves a level, because one saturated pixel can carry a level out of reach.
Both ends of the band matter. When the background rises, every count of a
track can fall into one class, and the upper end of the band then drags the
starved level along. Without it the dark level would stay behind and the ion
would read bright from then on.

Choosing the rate and the band
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reset values are ``w = 0x80``, ``k = 2`` and a band from 16 to 1,000
photoelectrons. The study below meets its targets with the reset weight
and rate, but the band must be set from the separation ``S`` of the bright
and dark means that you expect for the species. ``S`` is the bright ion's
photon number times the fraction of its PSF inside the aperture, in
photoelectrons. Set ``LO`` to
0.25 ``S`` and ``HI`` to 0.9 ``S``, both in Q12.4 (16 counts a
photoelectron). For an ion of 150 photons with 85 % of its light inside a
5x5 aperture, ``S`` is 127.5 photoelectrons, so ``LO`` is 0x1FE and ``HI``
is 0x72C. Program ``STATE_DARK`` and ``STATE_BRIGHT`` from the same
estimate.

With ``k = 2`` and this band the study of ``make state-study`` meets its
targets on 60 synthetic sequences. No reset value of the band fits every
use, because ``S`` depends on the aperture, the photon number and the
background. With the reset values the same sequences give 4.177 % misread
ion-frames from frame 20 (limit 1.962 %) and 22.052 % after the background
step (limit 3.275 %), measured by the script of ``make state-study`` with
``--reset-values``. Set the band of every species that you enable.

Levels across frames
~~~~~~~~~~~~~~~~~~~~

Levels belong to tracks and move with them when the track table renumbers
its sites. Each level pair carries the key it was made for: the confirmed
bit and the species of the track for discrimination. When a job arrives,
every site ``t`` of the job takes its levels as follows:

* a fresh site (a new track, or every site after the tracks were cleared)
  takes the programmed levels of its species (``STATE_DARK`` and
  ``STATE_BRIGHT``)
* a site whose key differs from the key of the levels of its origin takes
  the programmed levels of its species. This covers an acquisition (the
  confirmed bit rises), a declared reorder (the confirmed species changes)
  and a change of the species of an unconfirmed track.
* any other site keeps the levels of its origin, whatever ion now sits
  there, because one species has one brightness

Levels of tracks that are not in the job are dropped. Levels are written,
and the report sent, only after the frame's end-of-frame marker has passed,
so an aborted frame leaves every level as it was and sends no report, and
no level depends on the cycle at which the track table finished the previous
frame.

Reading the levels
~~~~~~~~~~~~~~~~~~

You can read the levels over APB through the level window (``TRACK_LEVEL``
at 0x800 to 0xBFC, see :doc:`interface`). Track ``n`` of the window is site
``n`` of the last job that the discriminator has taken, which is entry
``n`` of the record of that job's frame, and it holds the levels after the
last frame classified. Word ``w`` of track ``n`` is at ``0x800 + 16n + 4w``.

.. list-table:: Words of one track
   :header-rows: 1
   :widths: 12 88

   * - Word
     - Content
   * - 0
     - Dark level ``D``, signed Q15.4, sign-extended to 32 bits
   * - 1
     - Bright level ``B``, signed Q15.4, sign-extended to 32 bits
   * - 2
     - Threshold ``D + ((w * (B - D)) >>> 8)``, sign-extended to 32 bits,
       with the weight ``w`` that ``STATE_WEIGHT`` now holds for the
       species of the level key
   * - 3
     - [0] held, 1 when ``n`` is below the number of sites of the job. [1]
       confirmed bit and [3:2] species of the level key. Other bits read 0.

Every word of a track that is not held reads 0. The next frame uses the
weight that it samples with its context, so word 2 is that frame's
threshold only if you leave ``STATE_WEIGHT`` as it is.

The table changes in two steps for every complete frame. Classification
writes each track's new levels after the end-of-frame marker, and the job of
the frame then renumbers the tracks to the job's sites and sets the number
held.
A read never delays either step. It is answered from a cycle in which
neither step reads the table and its own entry is not written, so it can
wait for one pass of classification or of the site beats. A read returns
each word either as it was before the update of its track or as it is
after it, and which of the two is not defined. Between the two steps a read
gives the new levels under the old numbering. The table does not change
from the moment the frame's record is written until the next frame's last
line is taken, so read the window in that interval, for example as soon as
``RING_HEAD`` has moved past the record, when you need the four words of
every track from one frame.

Frame steps
-----------

The discriminator works on one frame at a time, in frame order, and for
each frame:

1. Takes the frame context when the detector takes it from ingest, and
   samples the live ``STATE_*`` registers.
2. Waits until the track table has sent the job of every accepted frame
   before N. Frame N is then bound to the last of these jobs.
3. Reads the aperture rows of every discriminated track from frame N's bank,
   one 32-pixel segment per aperture row, in track order. A row is read only
   once the bank's watermark has passed it or the bank is complete or
   aborted. Rows outside the window are not read.
4. Waits for the end-of-frame or abort marker of the bank, and then releases
   the bank to the frame store. The frame store releases a bank only when
   the detector, the template matcher and the state discriminator have all
   released it.
5. For an aborted frame, discards the sums and goes on to the next frame.
   Otherwise it classifies the tracks and updates their levels in track
   order, one track a cycle, and offers the state report (see `State
   report`_) when at least one species is enabled.
6. Takes the job of frame N from the track table when it arrives, moves the
   levels to the job's sites, and hands the record fields of frame N to the
   record path (see `Record fields`_).

Because step 2 waits for the track table, a bank is held until the tracker
has finished the frame before it. On back-to-back frames this must happen
before the frame after next starts, or ingest holds the camera. The 2D
throughput measurement (``make test-top.measure``) checks it with 64 ions.

State report
------------

The state report of frame N is a numbered series of one-beat events of kind
6 (see :doc:`interface`, Events) with frame N's number in bits [31:0]. It
has ``max(1, ceil(T / 10))`` events, so it describes the same tracks as
entries 0 to ``T - 1`` of the record before frame N.

.. list-table:: Payload of report event r
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 19:0
     - Tracks ``10r`` to ``10r + 9``: bit ``2j`` is bright and bit
       ``2j + 1`` is discriminated for track ``10r + j``. Both are 0 for a
       track that is not discriminated or not held.
   * - 22:20
     - Report number ``r``
   * - 23
     - Last event of the series

The whole series is offered to the event queue in one cycle, after the
other events of that cycle. The queue takes it only when all of its events
fit behind them and no pending register is occupied. Otherwise the whole
series is dropped and ``CNT_STATE_DROPPED`` rises. A report is never held or
merged, because the record carries the same bits. The series of frame N
always leaves ahead of frame N's frame-done event.

Record fields
-------------

Every record entry carries the state of its site in that frame, in bits of
word 0 that release 1.0 left reserved (see :doc:`interface`, Record format).
Site ``n`` of frame N's record takes the result of track ``origin(n)`` of
frame N. A fresh site, a site beyond the tracks held and a site whose track
was not discriminated have all fields 0. The count in the record is ``C >>>
4`` (whole photoelectrons) saturated to signed 14 bits.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 38 8 54

   * - Signal
     - Dir
     - Description
   * - ``ingest_state_ctx_take``, ``ingest_state_ctx``
     - in
     - The frame context (``pxt_frame_ctx_t``), in the cycle in which the
       detector takes it from ingest
   * - ``regs_state_live``
     - in
     - Live parameters (``pxt_live_t``), of which the discriminator uses
       the ``state`` fields
   * - ``store_state_bank_state``
     - in
     - Watermark, complete and aborted flags of both banks
   * - ``state_store_req_valid``, ``_ready``, ``_req``
     - out/in
     - Segment reads (``pxt_seg_req_t``), as the matcher's
   * - ``store_state_resp_valid``, ``_resp``
     - in
     - Segment data (``pxt_seg_resp_t``), in request order
   * - ``state_store_release``, ``_release_bank``
     - out
     - One-cycle release of a bank
   * - ``track_state_job_valid``, ``_ready``, ``_job``
     - in/out
     - One job per tracked frame (``pxt_state_job_t``)
   * - ``track_state_site_valid``, ``_ready``, ``_site``
     - in/out
     - One beat per held site (``pxt_state_site_t``)
   * - ``track_state_rec_valid``, ``_ready``, ``_rec``
     - in/out
     - Record words from the track table (``pxt_rec_word_t``)
   * - ``state_result_rec_valid``, ``_ready``, ``_rec``
     - out/in
     - The same words with the state fields filled in
   * - ``state_result_report_valid``, ``_report``
     - out
     - One-cycle offer of a state report series (``pxt_state_report_t``)
   * - ``regs_state_level_req``, ``_addr``
     - in
     - Level window read of track ``n`` word ``w`` (``{n, w}``), held until
       answered
   * - ``state_regs_level_ack``, ``_data``
     - out
     - One-cycle answer with the word

Track table interface
~~~~~~~~~~~~~~~~~~~~~

After it has the search's answer for a frame, and before the first word of
that frame's record, the track table sends one job (``pxt_state_job_t``)
and then one site beat (``pxt_state_site_t``) for each of the ``sites``
sites it holds, in site order, with ``last`` on the final one. A job with
``sites = 0`` has no site beats. Every tracked frame sends a job, including
one in which the tracks were cleared. The job carries the tracked frame's
number, ``MODE``, ``ION_COUNT`` and window origin. A site beat carries the
site's origin (its index in the previous job) or the fresh mark, the track's
species, the confirmed bit and confirmed species from the search's answer,
and the prediction for the next frame, ``sat20(pos + vel)`` per axis after
the frame's update.

Record path
~~~~~~~~~~~

The record words of the track table pass through the discriminator on their
way to the result writer. Word 0 of entry ``n`` (word ``4 + 2n``) leaves
with the state fields of site ``n`` in the bits that the track table writes
as 0. The words of frame N's record are held until the fields of frame N are
ready, which is at most ``sites + 8`` cycles after the job's last site beat.
Every other word passes unchanged.

Timing
------

The reads of step 3 compete for the frame store with the writes, the
detector and the matcher, and have the lowest priority. With 32 ions in
linear mode and 9x9 apertures, 288 reads remain after the last pixel at
worst. The report must leave within 1,000 cycles of the frame's last pixel,
which ``make test-top.measure`` checks. Classification takes one cycle a
track in a pipeline of a few stages.

Design notes
------------

The discriminator (``rtl/state``) is one frame controller around four
parts: the aperture reader (``pxt_state_read``), the level pipeline
(``pxt_state_level``), the per-track tables and the record path
(``pxt_state_rec``). The controller takes one frame at a time through the
steps above. It pops the frame's context from a two-entry queue when it
releases the bank, so the context of the frame after next can arrive while
the frame is still classified and remapped.

When it binds a frame to the last job, the controller also compares the
frame's number with the job's. A rotating-mode frame whose job is not from
the frame just before it is handed to the reader and the classification
with no species enabled, so neither reads a pixel nor moves a level, and
every track's result is 0. The report is still offered when a species is
enabled in the frame's sample, with every discriminated bit 0, and the
remap runs as for any frame. ``pxt_state_chk`` asserts that such a frame
sends no read request and no discriminated bit (``a_stale_no_read``,
``a_stale_report``).

Aperture reads
~~~~~~~~~~~~~~

The reader walks the bound job's tracks in order. A three-stage geometry
pipeline reads the track, shifts its rounded prediction by the window move,
forms the aperture edges and clips them to the window. It then queues one
descriptor per discriminated track (eight places). The request register
issues one segment request per aperture row inside the window, at most one
a cycle, and keeps the request stable until the frame store takes it. A
tag per request waits in an eight-place queue until its response returns,
so up to eight reads are outstanding.

A discriminated track whose aperture has no row inside the window asks for
row -1. The frame store answers such a request at once without a RAM read,
so every discriminated track has at least one response in order and its
sum (0, clipped) is written like any other. The response pipeline selects
the aperture lanes, sums them in threes and then per row, adds the row to
the track's total and writes the total, saturated to 20 bits, with its
clipped and saturated flags, at the track's last row.

Levels and tables
~~~~~~~~~~~~~~~~~

The level pipeline has a fixed latency of seven cycles and takes one track
a cycle. Its stages are the differences, the weight product, the compare
with the threshold, the move of the class level, the band ends, the clamp,
and the saturation. The compare is made as ``C - D - ((w * (B - D)) >>>
8) >= 0``, which is exact.

.. list-table:: Storage
   :header-rows: 1
   :widths: 30 20 50

   * - Table
     - Size
     - Use
   * - Tracks of the bound job
     - 64 x 29 bits
     - Rounded prediction and key, written at the job, read by the reader
       and the classification
   * - Sums
     - 64 x 22 bits
     - Count and flags per track of the frame
   * - Results
     - 64 x 18 bits
     - Record fields by track, read at the remap through the origin
   * - Levels
     - 128 x 43 bits
     - Two copies of the levels and keys, one for the bound job's tracks
       and one filled at the remap for the next job's sites
   * - Record fields
     - 64 x 18 bits
     - Fields by site for the record words

The level table is one 1R1W register-file macro behind the RAM wrapper.
The others are flops behind the same wrapper, except the record fields,
which the record path reads in the cycle of the word. Classification reads
the bound copy at track ``t`` and writes it back, and the remap reads the
bound copy at ``origin(n)`` and writes the other copy at ``n``. The copies
change roles when the remap ends. No table is searched.

The level window (``pxt_state_window``) reads the bound copy through the
same read port, in a cycle in which classification and the remap leave it
free. It also waits while its own entry is written, because the macro
returns an undefined word for a read of an address written in the same
cycle. A three-stage pipeline forms the separation, the weight product and
the threshold, and the answer follows four cycles after the read.

The job of frame N is taken only after the record words of the previous
job's frame have all passed, because the record fields are held in one
table.

Measured cycles
~~~~~~~~~~~~~~~

``make test-state.unit`` measures the unit on its own, with a frame store
and a track table in the testbench:

* The report is offered ``T + 11`` cycles after the bank release for ``T``
  tracks, and 3 cycles after it when ``T`` is 0.
* The record words of frame N pass from the third cycle after the job's last
  site beat, well inside the ``sites + 8`` cycles that the record path
  allows.
* A level window read is answered 4 to 43 cycles after its request while
  frames of up to 64 tracks run (``test_state_window``, 4 to 48 over
  ``PXT_SEED`` 1 to 6).
