Track table and assignment
==========================

The track table keeps up to 64 tracks. Each frame it predicts every track,
builds a cost for every pairing of a track with an ion of the frame, has the
assignment engine choose the pairing of least cost, updates the tracks and
writes the frame's record. In linear mode the tracks are sites of a chain
along x, and the assignment keeps the chain order. In 2D mode the assignment
is an exact Kuhn-Munkres solve (see :doc:`assignment`). After each frame the
track table also hands its tracks and their predictions to the state
discriminator (see :doc:`state`).

Tracks live in window coordinates. A track without an ion comes to rest
and stays there however long its ion is dark, and it is kept for as many frames
as the coast limit of its species allows. When you move the frame window,
every track is moved by the same amount in the other direction, so it stays
on its ion on the sensor.

Everything in this chapter is bit exact. If you model it as written, your
model gives the same record words and the same events as the hardware.

Ports
-----

The track table is ``pxt_track`` and the assignment engine ``pxt_assign``.
All ports are in the ``clk`` domain, and the types come from ``pxt_pkg``.
The assignment ports are described in `Assignment interface`_.

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - Signal
     - Dir
     - Description
   * - ``fit_track_valid``, ``_ready``, ``_beat``
     - in/out
     - Ion stream (``pxt_ion_beat_t``), one start beat, the ions and one end
       beat per frame
   * - ``regs_track_live``
     - in
     - Live parameters, of which the track table uses ``TRACK_GAIN``,
       ``TRACK_COAST`` (one limit per species), ``ASSIGN_SKIP``,
       ``MOTION_CTRL``, ``MOTION_RATE`` and ``MOTION_LIMIT``
   * - ``regs_track_gate``
     - in
     - The gate table, one 16-bit gate per site or track
   * - ``track_assign_job_valid``, ``_ready``, ``_job``
     - out/in
     - One assignment job per frame (``pxt_assign_job_t``)
   * - ``track_assign_cost_valid``, ``_ready``, ``_cost``
     - out/in
     - One cost row per site (``pxt_cost_row_t``)
   * - ``assign_track_match_valid``, ``_ready``, ``_match``
     - in/out
     - One match beat per site (``pxt_match_t``)
   * - ``track_result_rec_valid``, ``_ready``, ``_rec``
     - out/in
     - Record words, header first. In ``pxt_top`` they pass through the
       state discriminator on their way to the result writer.
   * - ``track_state_job_valid``, ``_ready``, ``_job``
     - out/in
     - One job per tracked frame (``pxt_state_job_t``), see `State
       discriminator interface`_
   * - ``track_state_site_valid``, ``_ready``, ``_site``
     - out/in
     - One beat per held site (``pxt_state_site_t``)
   * - ``track_result_event_valid``, ``_event``
     - out
     - Ion-lost and motion events, one-cycle valid, never stalled
   * - ``track_count_ion_lost``, ``track_count_ion_overflow``
     - out
     - One-cycle counter increments
   * - ``track_perm_job_*``, ``track_perm_site_*``, ``perm_track_answer_*``
     - out/in
     - Search job, site beats and answer (see :doc:`permutation`). Left
       unconnected, the inputs answer at once with nothing confirmed.

Formats
-------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Quantity
     - Format
     - Notes
   * - Ion position
     - unsigned Q10.8
     - As received from the fitter, window coordinates
   * - Track position
     - signed Q11.8, 20 bits
     - Saturates at the format's range
   * - Track velocity
     - signed Q7.8, 16 bits
     - Pixels per frame, saturates
   * - ``ALPHA``, ``BETA``
     - unsigned Q0.8
     - Fixed predictor gains
   * - Coast count
     - unsigned 8 bits
     - Saturates at 255
   * - Micromotion estimate ``v``
     - signed Q5.9, 14 bits
     - As received from the fitter, px²
   * - Micromotion mean ``M``
     - signed Q5.16, 21 bits
     - Never leaves the range of ``v * 128``
   * - Estimate count ``c``
     - unsigned 8 bits
     - Saturates at 255
   * - Cost
     - unsigned 16 bits
     - Squared distance in units of 1/16 pixel squared, 0xFFFF forbidden
   * - Total cost
     - unsigned 24 bits
     - Never overflows at 64 sites by 64 ions

``sat20`` and ``sat16`` clamp a value to the signed 20-bit and 16-bit range.
``>>>`` is an arithmetic shift, which rounds toward minus infinity.

Frame steps
-----------

The track table takes a frame's ions between the frame's start and end
beats. It keeps the first 64 ions to arrive and sets the ion overflow status
of a frame that had more. The live parameters (``TRACK_GAIN``,
``TRACK_COAST``, ``ASSIGN_SKIP``, the gate table and the three motion
registers) are sampled when the start beat arrives. A frame whose end beat carries the aborted status is
discarded with its ions. It changes no track, writes no record and does not
count as a processed frame for step 1.

1. Clear or shift. If the frame's ``MODE`` or ``ION_COUNT`` differs from
   that of the previous processed frame, or it is the first frame after
   reset, every track is removed and the record's tracks-cleared status is
   set. Otherwise, if the frame's window origin (``X0``, ``Y0``) differs
   from that of the previous processed frame, every track's position is
   shifted by the difference before anything else uses it:

   .. code-block:: text

      pos.x = sat20(pos.x - (X0 - X0prev) * 256)
      pos.y = sat20(pos.y - (Y0 - Y0prev) * 256)

   The differences are signed and exact. Velocities are not changed.

2. Predict. Each track's prediction is ``pred = sat20(pos + vel)`` per axis.

3. Sort. The ions are sorted by x, ties kept in arrival order. Ion ``j``
   below is the j-th ion in this order.

4. Cost. For site ``i`` (the i-th track in chain order) and ion ``j``, with
   ``dx = ion.x - pred.x`` and ``dy = ion.y - pred.y`` in Q.8:

   .. code-block:: text

      cost(i, j) = min((dx*dx + dy*dy) >> 12, 0xFFFE)
      cost(i, j) = 0xFFFF   if cost(i, j) > GATE[i]

   The sum is computed exactly (up to 42 bits) before the shift.

5. Assign. In linear mode the assignment engine finds the order-preserving
   matching of least total cost (see `Dynamic program`_). In 2D mode it finds
   the partial matching of least total cost without the order constraint (see
   :doc:`assignment`).

6. Update. For a matched site, with ``r = meas - pred`` per axis:

   .. code-block:: text

      pos = sat20(pred + ((ALPHA * r + 128) >>> 8))
      vel = sat16(vel + ((BETA * r + 128) >>> 8))
      coast = 0

   The site takes the species of its ion. An unmatched site coasts:

   .. code-block:: text

      pos = pred
      vel = 0
      coast = min(coast + 1, 255)

   and it keeps its species. A coasting track therefore takes one last step
   to its prediction and then stands still. A site whose coast count then exceeds the
   coast limit of its species (the ``TRACK_COAST`` field of the species it
   keeps) is lost, so with a limit of 255 no track of that species is ever
   lost. A lost site is removed, an ion-lost event with its site index
   (before removal) is sent and ``CNT_IONS_LOST`` rises. Events leave in
   site order, one a cycle at most.

7. New tracks. Unmatched ions, in sorted order, start new tracks with ``pos
   = meas``, ``vel = 0``, a coast count of 0, the species of the ion and the
   new flag, while fewer than ``ION_COUNT`` tracks are held.

8. Reorder sites. The surviving tracks, in their previous site order, and
   the new tracks, in sorted order, are merged by their updated x position
   into the new site order. The merge looks at the first remaining track of
   each list and takes the new track only when its x is strictly less than
   that of the surviving track, so a surviving track comes first on equal x.
   The surviving tracks are not sorted again, so two of them that crossed
   keep their order.

9. Search. The track table sends the permutation search a job and one beat
   per held site, with the site's old index or the fresh mark, and waits for
   the answer (see :doc:`permutation`).

10. Record. The track table sends the state discriminator the frame's job
    and site beats (see `State discriminator interface`_), and then the
    record. The record holds one entry per site ``0`` to ``ION_COUNT - 1``
    and then one motion word per site ``0`` to ``ION_COUNT - 1``, so it is
    ``4 + 3 * ION_COUNT`` words long (see :doc:`interface`, Record format). The reported position is the
    updated track position clamped to ``0`` to ``WIDTH * 256 - 1`` in x and
    ``0`` to ``HEIGHT * 256 - 1`` in y. The state fields of entry word 0
    are written as 0, and the state discriminator fills them in.

When a site is removed or inserted, every later site is renumbered. The
search beats of step 9 name each site's old index, so the search moves its
confirmed species with the sites, and a new site acquires its species on its
own without a global clear.

Record fields
~~~~~~~~~~~~~

You find the header and entry layouts in :doc:`interface`. The table below
gives the values that the track table puts in them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - Tracks held
     - Tracks after steps 6 to 8
   * - Ions received
     - Ions kept, at most 64
   * - Frame status
     - Calibration error, candidate overflow and crowded as the end beat
       carries them. Ion overflow when more than 64 ions arrived or the end
       beat carries it. Tracks cleared from step 1.
   * - Tracks matched
     - Sites matched to an ion in step 5 (new tracks are not counted)
   * - Total cost
     - ``D(S, N)`` of the dynamic program in linear mode, and the total of
       the answer as :doc:`assignment` defines it in 2D mode
   * - Present, coasting, new
     - Present for a site that has an ion in this frame (matched or new),
       coasting for a site that has none, new for a track started in step 7
   * - Best score, margin, unfitted, converged, clipped
     - From the site's ion when it is present, otherwise 0
   * - Species
     - The track's species (see steps 6 and 7)
   * - Coast count
     - The track's coast count after step 6, 0 for a new track
   * - Species confirmed, confirmed species
     - From the search's answer for the site
   * - Header words 2 and 3
     - From the search's answer

Micromotion averages
--------------------

Each track keeps, beside its position and velocity, a running average of
its ions' micromotion estimates ``vx`` and ``vy`` (see :doc:`fitter`, Width
rounds), a count of the estimates taken and an alarm. They live in the
track table, so they move with their track whenever sites are removed,
inserted or renumbered, and a declared reorder, which changes only species,
leaves them with their tracks.

The track table samples ``MOTION_CTRL``, ``MOTION_RATE`` and
``MOTION_LIMIT`` with the other live parameters at the start beat. The
estimator is on for a track when ``ROUNDS`` is not 0 and ``ENABLE`` is set
for the track's species after steps 6 and 7. With ``k`` the rate of that
species and ``v`` the ion's ``vx`` (likewise ``vy``) as a signed Q5.9
integer, each track keeps ``M``, a signed 21-bit average with 16 fraction
bits, and a count ``c`` of 0 to 255. After steps 6 and 7, for every track
held:

1. A track whose estimator is off has ``M = 0``, ``c = 0`` and its alarm
   clear, without an event.

2. A track with an ion in this frame (matched in step 5 or started in step
   7) whose ion's motion flags have ``estimated`` set and ``clipped``,
   ``singular`` and ``saturated`` clear takes the estimate, per axis:

   .. code-block:: text

      s = min(k, bit_length(c))        bit_length(0) = 0, bit_length(1) = 1,
                                       bit_length(2) = bit_length(3) = 2, ...
      M = M + ((v * 128 - M) >>> s)
      c = min(c + 1, 255)

   with ``c`` the count before the estimate. Every other track keeps ``M``
   and ``c``. ``converged`` does not gate the average.

3. The reported average is ``avg = M >>> 7`` per axis (signed Q5.9). With
   ``L`` the ``MOTION_LIMIT`` of the species and the sum taken exactly, the
   alarm rises when it is clear, ``c >= 2^k`` and ``avg_x + avg_y >= L``,
   and falls when it is set and ``4 * (avg_x + avg_y) < 3 * L``.

A new track starts with ``M = 0``, ``c = 0`` and its alarm clear, and its
first estimate starts the average: with ``c = 0`` the shift ``s`` is 0, so
``M`` becomes ``v * 128`` exactly. The shift then grows with the count (0,
1, 2, 2, 3, 3, 3, 3, 4, ...) until it reaches ``k`` at ``c = 2^(k-1)``,
so that the early estimates weigh about alike instead of the first one
weighing most. From then on the average moves at the rate ``2^-k``, which
it has done for ``2^(k-1)`` estimates when the count first allows the alarm
(``c >= 2^k``). With ``k = 0`` every estimate replaces the average. The
warm-up is a choice of this design, beside the rate: with
the first estimate at full weight it would still weigh about 0.38 at frame
16 with ``k = 4``, and ``make motion-study`` measured the alarm with both
rules (see :doc:`fitter`, Micromotion study). A lost track, and every track of a
cleared table, takes its average and alarm with it and sends no motion
event. An aborted frame changes no average, count or alarm. The count ``c``
is not reported. It is kept across changes of ``MOTION_RATE`` and
``MOTION_LIMIT``, so a frame with a new limit can raise or drop the alarm
of a track that has no ion in it.

Each change of an alarm in step 3 sends a motion event (kind 7) with the
track's site index after step 8 and bit 6 set for a rise. Motion events
leave after the frame's ion-lost events, in site order, one a cycle at
most, and a frame's events all leave before its first record word. They
are raised ahead of the frame's order-acquired, reorder and order-report
events. A track whose estimator is switched off loses its alarm without an event, and its
first estimate after the estimator is switched on again starts a new
average.

The motion section of the record (see :doc:`interface`, Record format)
holds one word per entry ``0`` to ``ION_COUNT - 1``. For a held track whose
estimator is on it carries ``avg`` per axis, the alarm, and, when the track
has an ion in this frame, that ion's ``vx``, ``vy`` and motion flags as the
fitter sent them (0 otherwise). The word is 0 for a track whose estimator
is off and for an entry past the tracks held.

State discriminator interface
-----------------------------

Every tracked frame sends one job (``pxt_state_job_t``) and then one site
beat (``pxt_state_site_t``) for each of the ``sites`` sites held after step
8, in site order, with ``last`` on the final one. A job with ``sites = 0``
has no site beats. A frame that clears its tracks sends a job too, and an
aborted frame sends none. The job leaves after the search's answer, and the
first record word of the frame is offered only once the last site beat has
been taken, so you see the job, its sites and the record in that order.

.. list-table:: Job fields
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``frame_num``
     - The frame's number
   * - ``mode``, ``ion_count``
     - The frame's ``MODE`` and ``ION_COUNT``
   * - ``win_x0``, ``win_y0``
     - The frame's window origin
   * - ``sites``
     - Tracks held after step 8
   * - ``cleared``
     - The tracks were cleared in step 1

.. list-table:: Site beat fields
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``site``
     - The site index, from 0
   * - ``origin``, ``fresh``
     - The site's index in the previous job (before this frame's update),
       or ``fresh`` set and ``origin`` 0 for a track started in step 7. After
       a clear every site is fresh.
   * - ``species``
     - The track's species (see steps 6 and 7)
   * - ``confirmed``, ``conf_species``
     - From the search's answer for the site. ``conf_species`` is 0 while
       the site is unconfirmed.
   * - ``pred_x``, ``pred_y``
     - The prediction for the next frame, ``sat20(pos + vel)`` per axis
       from the updated track
   * - ``last``
     - Set on the final beat

Both streams have a ready, and the state discriminator can hold either of
them for as long as it likes. The track table then waits with its record
and takes no ion beat of the next frame, so a frame is never lost or
reordered, but upstream units stall behind it.

Assignment interface
--------------------

For each frame the track table sends the assignment engine one job, then one
cost row per site in site order, and the engine answers with one match beat
per site in site order. The job carries the number of sites ``S`` (the tracks
held after step 1), the number of ions ``N``, both skip costs and the linear
bit. A cost row carries all 64 costs of its site, and the engine ignores the
entries at ``N`` and above. The track table sets them to 0xFFFF.

A match beat names its site, whether the site is matched and the index of
its ion in sorted order (0 when unmatched), and sets ``last`` on the final
beat. A job with ``S = 0`` takes no cost rows and is answered by one beat for
site 0 with ``matched = 0`` and ``last = 1``, which the track table reads as
the end of the answer and not as a site.

The total cost does not cross this interface. The track table recomputes it
from the answer as the sum of the costs of the matched pairs plus ``SKIP_SITE``
for every unmatched site and ``SKIP_ION`` for every unmatched ion. In linear
mode this is ``D(S, N)`` of the path that the engine chose.

Dynamic program
---------------

With ``S`` sites, ``N`` ions, ``ss = SKIP_SITE`` and ``si = SKIP_ION``, the
engine evaluates for ``i = 0..S`` and ``j = 0..N``:

.. code-block:: text

   D(0, 0) = 0
   D(i, 0) = i * ss
   D(0, j) = j * si
   M = D(i-1, j-1) + cost(i-1, j-1)   (not allowed when the cost is 0xFFFF)
   A = D(i-1, j) + ss                  (site i-1 has no ion)
   B = D(i, j-1) + si                  (ion j-1 is left unmatched)
   D(i, j) = min(M, A, B)

On equal values the engine prefers M, then A, then B. The traceback starts at
``(S, N)`` and follows the chosen step back until ``i`` or ``j`` reaches 0,
matching site ``i-1`` with ion ``j-1`` on every M step. The result is a
partial matching in which no site and no ion is used twice, the matched pairs
keep the chain order, and the total cost ``D(S, N)`` is least among all such
matchings. Sums are 24 bits wide.

The engine stores the cost rows in its cost RAM as they arrive and computes
one DP row at a time over all 65 columns. It first forms ``A'(j) = min(M,
A)``, M on a tie, then takes ``D(i, j) = min over j' <= j of A'(j') + (j -
j') * si`` with a parallel prefix of seven levels, in which a column takes
its partner ``2^k`` columns to the left plus ``2^k * si`` only when that is
strictly less. A column that keeps its own ``A'`` records M or A, one that
does not records B, which is the tie rule above. Each level is one cycle, so
a row takes eight cycles. Row 0 runs through the same levels while the first
cost row is on its way. The two decision bits of each cell go to the
decision RAM, one row per site, and the traceback steps one cell a cycle.

.. list-table:: Cycles of one job, match ready held high
   :header-rows: 1
   :widths: 40 60

   * - Part
     - Cycles
   * - Forward pass
     - 8 a row for rows 0 to ``S``, each row waiting for its cost row
   * - Traceback
     - At most ``S + N + 2``
   * - Match beats
     - ``S + 1``
   * - Last match beat after the last cost row
     - At most ``9 * S + N + 12`` for ``S >= 1``, 2 for ``S = 0``

Timing
------

The ions are sorted as they arrive. Each ion is compared with every held ion
at once and placed behind those whose x is less than or equal, so the sorted
list is complete one cycle after the last ion. Costs are built eight pairs a
cycle, one row a time, in lanes with one stage for the differences, one for
the squares, one for the sum and one for the gate. The update handles one
site a cycle as the match beats arrive, and the merge writes one site a cycle.
The origin shift of step 1 moves one site a cycle and adds ``sites + 3``
cycles to a frame whose window moved. The averages of a site are updated in
a pipeline of five stages behind the merge, which writes them beside the
merged site and raises its motion event. The state job and its site beats take
``sites + 6`` cycles ahead of the first record word when the state
discriminator takes them at once. With 32 sites and 32 ions and every output
always ready, the first record word leaves 469 cycles after the end beat is
taken and the last of the 100 words 568 cycles after it (``make
test-track.table``, test ``test_latency``).

The track table takes no ion beat from the end beat of a frame until the last
word of its record has been issued.
