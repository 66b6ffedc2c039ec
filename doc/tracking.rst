Track table and assignment
==========================

The track table keeps up to 64 tracks. Each frame it predicts every track,
builds a cost for every pairing of a track with an ion of the frame, has the
assignment engine choose the pairing of least cost, updates the tracks and
writes the frame's record. In linear mode the tracks are sites of a chain
along x, and the assignment keeps the chain order. In 2D mode the assignment
is an exact Kuhn-Munkres solve (see :doc:`assignment`). Rotating mode is 2D
mode in a frame that turns with the crystal (see `Rotating mode`_). After each frame the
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
       ``MOTION_CTRL``, ``MOTION_RATE``, ``MOTION_LIMIT`` and the five
       live ``ROT_*`` registers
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
     - Rotation, ion-lost and motion events, one-cycle valid, never stalled
   * - ``track_count_ion_lost``, ``track_count_ion_overflow``
     - out
     - One-cycle counter increments
   * - ``track_count_rot_coasted``, ``_rejected``, ``_lost``
     - out
     - One-cycle counter increments of rotating mode
   * - ``track_regs_rot_angle``, ``track_regs_rot_rate``
     - out
     - ``theta`` and ``omega`` for ``ROT_ANGLE`` and ``ROT_RATE``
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
   * - Angle ``theta``, rate ``omega``, ``delta``
     - binary angle, 24 bits
     - 2^24 a turn, ``theta`` unsigned, the others signed
   * - Sine, cosine
     - signed Q1.18, 20 bits
     - From the CORDIC unit
   * - Rotation centre
     - unsigned Q16.8, 24 bits
     - Sensor coordinates

``sat20`` and ``sat16`` clamp a value to the signed 20-bit and 16-bit range.
``>>>`` is an arithmetic shift, which rounds toward minus infinity.

Frame steps
-----------

The track table takes a frame's ions between the frame's start and end
beats. It keeps the first 64 ions to arrive and sets the ion overflow status
of a frame that had more. The live parameters (``TRACK_GAIN``,
``TRACK_COAST``, ``ASSIGN_SKIP``, the gate table, the three motion
registers and ``ROT_GAIN``, ``ROT_MIN``, ``ROT_LIMIT``, ``ROT_RESIDUAL`` and
``ROT_COAST``) are sampled when the start beat arrives. A frame whose end beat carries the aborted status is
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
    record. The record holds one entry per site ``0`` to ``ION_COUNT - 1``,
    then one motion word per site ``0`` to ``ION_COUNT - 1`` and two
    rotation words, so it is ``6 + 3 * ION_COUNT`` words long (see
    :doc:`interface`, Record format). The reported position is the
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
       the answer as :doc:`assignment` defines it in 2D mode, from the costs of step 4 (in
       rotating mode the lab costs, see `Rotating mode`_)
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

Rotating mode
-------------

Rotating mode (``MODE`` 2) tracks a planar crystal in a Penning trap,
which turns about the trap axis between frames at a rate that the
rotating wall sets. It is 2D mode with every track kept in a frame that
turns with the crystal. The track table estimates the crystal's angle in
every frame and turns the predictions by it, so a crystal that turns by a
large angle between frames gates and assigns as tightly as a still one,
and a dark ion's coasting prediction turns with its neighbours.

The camera is assumed to expose for a time short compared with the
rotation, or to be strobed at the rotating wall's phase, so that each frame
sees the ions at one angle. A smear along the orbit is not modelled. With
the micromotion estimator on, it reads as motion along the orbit.

Rotating-frame state
~~~~~~~~~~~~~~~~~~~~

You program the rotation centre ``c`` in sensor coordinates with 1/256
pixel resolution (``ROT_CENTER_X``, ``ROT_CENTER_Y``, unsigned Q16.8, in
the shadow set). Every track keeps its position and velocity in the
rotating frame, relative to ``c``, in the track formats above. A move of
the frame window therefore moves no track, and step 1 shifts nothing in
rotating mode.

The table keeps the crystal's angle ``theta`` and rate ``omega`` as binary
angles, 2^24 a turn. ``theta`` is unsigned and ``omega`` signed, both 24
bits, and every sum of angles below wraps modulo 2^24 (``wrap24``). ``F``
is the number of the last frame processed in rotating mode, and a count
``rejects`` of consecutive rejected frames, a ``locked`` flag and a
pending clear complete the state.

Arithmetic
~~~~~~~~~~

Sine and cosine are signed Q1.18 (20 bits). Every turn in this section
has the same form. For an angle ``a`` with sine ``S`` and cosine ``C`` and
a vector ``(x, y)`` of signed 20-bit Q.8 values, the turn is exact:

.. code-block:: text

   tx = C * x - S * y
   ty = S * x + C * y             (both Q.26, at most 40 bits)

and the turn back by ``-a`` is ``C * x + S * y`` and ``-S * x + C * y``.
A turn is rounded to Q.8 as ``(t + 2^17) >>> 18`` and to Q.16 as
``(t + 2^9) >>> 10``.

``sincos(a)`` gives ``(S, C)`` from a rotating CORDIC. With ``a`` taken as
a signed 24-bit value:

.. code-block:: text

   fold = (a >= 2^22) or (a < -2^22)        more than a quarter turn
   r    = wrap24(a - 2^23) as signed, if fold; otherwise a
   if r == 0:  S = 0, C = 2^18
   else:
     x = 163008219     (round(K * 2^28), K = 0.6072529350088813)
     y = 0
     z = r * 2^6       (2^30 a turn)
     for i in 0 .. 27:
       if z >= 0:  x, y, z = x - (y >>> i), y + (x >>> i), z - A[i]
       else:       x, y, z = x + (y >>> i), y - (x >>> i), z + A[i]
     C = (x + 2^9) >>> 10
     S = (y + 2^9) >>> 10
   if fold:  S, C = -S, -C

``A[i] = round(atan(2^-i) * 2^30 / (2 pi))``, rounded half away from zero,
and ``K`` is the CORDIC gain of 28 iterations, ``prod 1 / sqrt(1 +
2^-2i)``. The shifts are arithmetic and the values exact integers. The
quarter-turn fold keeps ``|z|`` within the CORDIC's range, and the angles 0
and a half turn give their exact sine and cosine, so a turn by 0 changes
nothing.

``vector(X, Y)`` gives the angle and the magnitude of the vector ``(X, Y)``
of two signed integers from a vectoring CORDIC on the two values after
normalizing them:

.. code-block:: text

   if X == 0 and Y == 0:  angle = 0, mag = 0
   else:
     s = bit_length(max(|X|, |Y|)) - 30
     x = X >>> s,  y = Y >>> s,  z = 0      (X << -s, Y << -s when s < 0)
     if x < 0:  x, y, z = -x, -y, 2^29
     for i in 0 .. 27:
       if y >= 0:  x, y, z = x + (y >>> i), y - (x >>> i), z + A[i]
       else:       x, y, z = x - (y >>> i), y + (x >>> i), z - A[i]
     angle = wrap24((z + 2^5) >>> 6) as signed
     g     = (x * 2608131496 + 2^31) >> 32
     mag   = g << s                         (g >> -s when s < 0)

``2608131496`` is ``round(K * 2^32)``. ``bit_length(v)`` is the number of
bits of ``v`` without leading zeros. The normalized values lie below 2^30
in magnitude, ``x`` stays below 2^32 and ``z`` within a turn. For a vector
shorter than 2^29 the last shift floors the magnitude, so it can be one
unit low, far below anything the residual test can see.

Frame steps
~~~~~~~~~~~

In rotating mode a tracked frame runs steps 1 to 10 of `Frame steps`_ with
the changes below. ``N`` is the frame's number, ``S`` the tracks held after
step 1, ``X0``, ``Y0`` the frame's window origin and ``(CX, CY)`` its
centre. The lab offset of the frame is ``OX = CX - 256 * X0`` and ``OY =
CY - 256 * Y0``, exact and signed. For an ion of the frame, ``m = (sat20(x
- OX), sat20(y - OY))`` is its position relative to the centre.

1. Clear. The tracks are cleared as in step 1, and also when the previous
   rotating-mode frame declared the rotation lost. The origin shift is not
   made. A frame that clears its tracks is an acquiring frame. It sets
   ``theta = 0``, ``omega = ROT_STEP``, ``rejects = 0`` and ``locked = 0``,
   skips steps 2, 3, 5 and 6 below and starts a track at ``m`` for every
   kept ion, while fewer than ``ION_COUNT`` tracks are held, as step 7
   does. Its assignment has no sites, so its total cost is ``N *
   SKIP_ION`` as in 2D mode.

2. Step. Otherwise, if the frame's ``ROT_STEP`` differs from that of the
   previous processed frame, ``omega = ROT_STEP``. Then ``k = (N - F) mod
   2^32`` and

   .. code-block:: text

      theta_p = wrap24(theta + (k mod 2^24) * omega)

   ``k`` is 1 when no frame was lost. Frame numbers count every start of
   frame, so an aborted frame counts in ``k``. A gap that ingest cannot
   see, a frame whose start never arrived, is not covered.

3. Predict. With ``(S_p, C_p) = sincos(theta_p)`` and ``P =
   sat20(pos + vel)`` per axis for each held track, ``t`` is ``P`` turned by
   ``theta_p``. The lab prediction ``L = sat20(round8(t) + O)`` per axis
   takes the place of ``pred`` in the cost of step 4, so gates and costs
   are in lab pixels of the window exactly as in 2D mode. The fine
   prediction ``q = round16(t)`` per axis, signed and 30 bits wide, goes to
   the sums.

4. Assign. The assignment engine solves the frame as in 2D mode.

5. Sum. Over the sites matched to an ion in step 4, with ``q`` of the
   site and ``m`` of its ion, the table forms the exact sums

   .. code-block:: text

      n  = number of matched sites
      Sx = sum (qx * my - qy * mx)          Q.24 px^2
      Sd = sum (qx * mx + qy * my)          Q.24 px^2
      Q2 = sum (qx^2 + qy^2)                Q.32 px^2
      M2 = sum (mx^2 + my^2)                Q.16 px^2

6. Lock. The frame has too few tracks when ``n < ROT_MIN`` or ``2n < S``.
   Such a frame coasts: ``theta = theta_p``, ``omega`` is kept, and it is
   counted in ``CNT_ROT_COASTED``. It neither counts towards a loss nor
   clears ``rejects``. Otherwise ``(delta, mag) = vector(Sd, Sx)``, the
   least-squares angle that carries the predictions onto the ions and the
   magnitude of the sums, and the residual of that rotation is

   .. code-block:: text

      R = max(0, Q2 + M2 * 2^16 - mag * 2^9) >> 24     Q.8 px^2

   the squared misfit left after the rotation. The frame is accepted when
   ``|delta| <= ROT_LIMIT`` and ``R <= ROT_RESIDUAL * n``. Then

   .. code-block:: text

      theta = wrap24(theta_p + delta)
      omega = wrap24(omega + ((ROT_GAIN * delta + 128) >>> 8))
      rejects = 0

   and the first accepted frame after a clear sets ``locked`` and sends a
   rotation event with the locked payload. ``theta`` takes the whole
   correction, so no common turn reaches the track updates, where the
   velocities would absorb part of a rate error and leave dark tracks
   behind. Only ``omega`` has a gain.

   A frame that fails either test is rejected: ``theta = theta_p``,
   ``rejects = min(rejects + 1, 15)`` and ``CNT_ROT_REJECTED`` rises.
   When ``rejects`` is then at least ``ROT_COAST`` the rotation is lost: a
   rotation event with the lost payload is sent, ``CNT_ROT_LOST`` rises,
   ``rejects`` returns to 0, and the next frame in rotating mode clears
   the tracks and the confirmed order as a change of ``MODE`` does.

7. Update. On an accepted or coasting frame, with ``(S, C) =
   sincos(theta)`` of the final angle, each kept ion is turned back by
   ``-theta`` into the rotating frame, ``u = sat20(round8(m turned back))``
   per axis, and steps 6 to 8 run as in 2D mode with ``u`` in place of the
   ion's position. A new track therefore starts at ``u``. The sorted order
   of step 3 stays the order of the ions' lab x.

   A rejected frame changes no track. Steps 6 to 9 are skipped: there is
   no update, no coast count moves, no track starts or is lost, no
   average moves, and no ion-lost or motion event is sent. The search of
   step 9 is not asked, so order acquisition and the permutation test keep
   their counts.

8. Outputs. For the record, each held track's position is turned by
   ``theta`` and placed in the window, ``round8(pos turned) + O`` per
   axis, and then clamped as step 10 clamps it. For the state
   discriminator's job, each held track's ``P = sat20(pos + vel)`` is
   turned by ``theta + omega`` (one step ahead) into ``sat20(round8(P
   turned) + O)``.

``F`` becomes ``N`` after every processed rotating-mode frame. The first
frame after a clear never counts towards a loss, because it has no
matched tracks. An aborted frame changes nothing here.

A committed change of ``ROT_STEP`` sets ``omega`` from the first frame that
carries it and keeps ``theta`` and the tracks. A change of ``ROT_CENTER_X``
or ``ROT_CENTER_Y`` keeps the tracks relative to the new centre, so their
lab positions move with it.

Rejected frames
~~~~~~~~~~~~~~~

A rejected frame still writes its record and sends its state job. When it
declares the rotation lost, its job has ``clear_next`` set, so that the
state discriminator treats the next frame as it treats the first frame of
a new ``MODE`` (see :doc:`state`). The
record shows every held track as it was: the coasting flag set and the
present and new flags clear, its coast count, species and confirmed
species unchanged, and the fields taken from an ion (scores, margin,
fitter flags and the motion word's frame fields) 0. The motion word keeps
the track's average and alarm, and is 0 as always when the estimator is off
for the track's species. The header reports 0 tracks matched and a
total cost of 0. Header words 2 and 3 repeat those of the last frame that
the search answered, with bits 56 and 57 of word 2 cleared. In the state
job every site beat has its own index as ``origin`` and ``fresh`` clear.

Rotation words
~~~~~~~~~~~~~~

Every record ends with two rotation words (see :doc:`interface`, Record
format), which are 0 outside rotating mode. ``theta`` and ``omega`` are the
values after the frame. ``k`` saturates at 255 and is 0 on an acquiring
frame. The tracks used are ``n`` of step 5 (0 on an acquiring frame).
``delta`` and ``R`` (saturated at 2^24 - 1) are given for an accepted or
rejected frame and are 0 otherwise. Exactly one of the status bits
accepted, coasted, rejected and acquired is set. Lost is set on the
rejected frame that declares the loss and locked on the accepted frame
that sends the locked event.

``ROT_ANGLE`` and ``ROT_RATE`` read ``theta`` and ``omega`` after the last
processed rotating-mode frame. They are 0 after reset and keep their values
through frames of the other modes. A frame's values are there before its
first record word leaves the track table.

Rotation events
~~~~~~~~~~~~~~~

A rotation event (kind 8) carries the locked (bit 0) or lost (bit 1)
payload. It changes the sequencer's picture of the crystal, so it is never
lost, and it merges into a pending register of its own as the other
state-changing kinds do. The track table raises a frame's rotation event
before its ion-lost and motion events, on the same port, one event a
cycle.

State discrimination
~~~~~~~~~~~~~~~~~~~~

The apertures of frame ``N`` come from the job of the frame tracked before
it, whose predictions are made for one step. In rotating mode a frame whose
bound job is not from frame ``N - 1`` is not discriminated, because at a
large rate its apertures would sit a whole step off (see :doc:`state`).

Timing
~~~~~~

The turns share one pipeline at one track a cycle: the predictions of step
3, the turn of the matched sites for the sums as their match beats arrive,
the turn back of the kept ions, and the two output turns of step 8. Sine,
cosine, angle and magnitude come from one iterative CORDIC unit, which
takes two cycles an iteration (65 cycles a run) and runs at most four times
a frame (``theta_p``, the
sums, ``theta``, ``theta + omega``). The match beats are held in the track
table until the lock decision, and the update then reads them back. In
rotating mode a frame therefore spends about ``3 * S + 2 * N`` cycles in
turns and a few dozen cycles in each CORDIC run beyond its time in 2D
mode.

Rotation study
~~~~~~~~~~~~~~

``make rotate-study`` measures the targets of rotating mode on the
reference model. It feeds synthetic planar crystals to the model's track
table and permutation search at the track table's input, as the reorder
target (``make reorder``) is measured at the search alone. It takes about
7 minutes on two processes, writes its figures and every miss to
``rotate_study/`` in the build folder, and fails when a target is missed.
``dv/model/test_rotate_study.py`` checks its mechanics in CI: the
sequences against their plan, the measures on planted cases and four short
sequences from end to end.

Each sequence is 100 frames of one crystal, drawn with NumPy at a fixed
seed. The crystal is made of the 7 to 64 sites of a triangular lattice at 6
to 8 pixels that lie nearest the trap axis, centred on it, in a 512x128
window that holds every ion at every angle, with two to four species spread
over the sites. Each frame gives the track table one ion per bright site,
at the site turned by the true angle plus Gaussian noise of 0.02 to 0.1
pixel per axis, with scores drawn as the reorder target draws them at
1,000 photons per ion (widened to three and four species). The true angle
advances by 0, 0.05, 0.5 or 2.0 rad a frame in either sense, with a jitter
of 0.005 rad drawn afresh in every frame. ``ROT_STEP`` is off by up to 1 %
of the step plus 0.002 rad, and the programmed centre by up to 0.5 pixel.

.. list-table:: Sequences of the study
   :header-rows: 1
   :widths: 15 15 70

   * - Set
     - Sequences
     - Content
   * - Main
     - 1,000
     - The four steps in turn. Half of the sequences at every step exchange
       two neighbouring ions of different species between two frames (at
       frame 10 to 85). A third of them have up to a quarter of their ions
       dark for 1 to 20 frames, and a dark ion gives the track table no ion.
   * - Jump
     - 200
     - The angle jumps by 0.3 rad between two frames (at frame 10 to 85)
   * - Abort
     - 200
     - 2.0 rad a frame, with one frame (10 to 85) aborted. The track table
       never sees it, but its number counts.

``ION_COUNT`` is the number of sites. The coast limit is 255 for every
species, so a dark ion keeps its track, the gates are open and
``ASSIGN_SKIP`` holds its reset value. The search runs with the settings
of the reorder target (``ACQUIRE`` margin 500 over 2 frames, ``REORDER``
margin 2,000 over 2 frames).

A track belongs to the site of the ion that started it. It keeps its ion in
a frame when the ion it took is its own site's, or, when it took none, when
its reported position lies nearer its own site than any other. Track-frames
are counted from the third frame after each acquiring frame, dark tracks
included. A track that takes another site's ion after its acquiring frame
is a relabelling, which is silent unless the rotation is declared lost
within ``ROT_COAST + 1`` frames. A planted exchange is declared when the
search declares the exchange of the two tracks on the exchanged sites in
the frame of the exchange or in one of the two after it, with no reorder
before. ``theta`` is compared with the true turn since the acquiring frame
on every accepted frame, and so is the angle of two float64 versions of the
algorithm (``dv/model/rot_float.py``): one fed each frame the model's own
tracks, ``theta_p`` and assignment, and one that runs free on the same
ions. ``ROT_RATE`` is read after the last frame. A jump or abort sequence
passes when the rotation is declared lost within ``ROT_COAST + 1`` frames
of the disturbance with no relabelling before, or when every track keeps
its ion to the end.

.. list-table:: Targets with the reset values of the ROT_* registers, ``make rotate-study``
   :header-rows: 1
   :widths: 36 48 16

   * - Target
     - Measured
     - Met
   * - Every track keeps its ion on at least 99.9 % of track-frames
     - 99.997 % (105 of 3,368,090 missed)
     - yes
   * - No rotation lost on at least 99.5 % of sequences
     - 99.5 % (5 of 1,000 lost)
     - yes
   * - At most 0.5 % of exchange-free sequences raise a reorder
     - 0 of 500
     - yes
   * - At least 97 % of planted exchanges declared within three frames
     - 38.4 % (192 of 500): 141 of 141 with two species, 51 of 178 with
       three, 0 of 181 with four
     - no
   * - RMS of ``theta`` against the truth within 5 % of float64's
     - 289.36 mrad. Fed float64 289.36 mrad (ratio 1.0000), free-running
       float64 289.33 mrad (1.0001). By step, against the free-running
       version: 7.54 and 2.83 mrad at 0 rad, 8.40 and 4.78 at 0.05 rad,
       532.79 and 532.71 at 0.5 rad, 226.02 and 226.21 at 2.0 rad
     - fed yes, free no at 0 and 0.05 rad
   * - ``ROT_RATE`` within 0.1 % of the true step plus 0.0005 rad
     - 589 of 999 sequences (233 and 242 of 250 at 0 and 0.05 rad, 17 of
       249 at 0.5 rad, 97 of 250 at 2.0 rad). One sequence lost its rotation
       in its last frame and has no rate
     - no
   * - ``delta`` times the RMS radius within 1/256 pixel of float64 on at
       least 99.9 % of frames
     - 138,196 of 138,196 frames, at most 0.000061 pixel
     - yes
   * - Turned predictions and turned-back ions within 1/256 pixel of
       float64
     - at most 0.00203 pixel
     - yes
   * - Jump set: identity kept or the loss declared within ``ROT_COAST +
       1`` frames in at least 99 %
     - 200 of 200, every rotation declared lost
     - yes
   * - Abort set, the same
     - 200 of 200, identity kept and no rotation lost
     - yes
   * - Silent relabellings counted and listed
     - none in 1,400 sequences
     - yes

Three things limit these figures.

The angle is fitted about the programmed centre. When the centre is off,
each ion seen in the rotating frame circles its site once a turn, the
track filters lag that circle, and the fit takes a small rotation out of
every frame that adds up. ``theta`` and ``omega`` then drift away from the
truth while the tracks turn the other way in the rotating frame, so the
identity holds. A dark track stands still in the rotating frame, however,
and falls behind its turning neighbours. Every identity miss and every lost
rotation of the main set comes from a dark ion at 0.5 rad a frame coming
back off its track. The drift grows roughly with the square of the centre
error. At 0.5 rad a frame, on the first 200 main sequences with
``ROT_GAIN`` 0x08, the RMS of ``theta`` is 8.06, 11.38, 29.34 and 107.66
mrad with the centre off by up to 0, 0.05, 0.1 and 0.2 pixel, and
``ROT_RATE`` meets its target on 48, 48, 40 and 18 of 50 sequences (the
script of ``make rotate-study`` with ``--sequences 200 --jumps 0 --aborts
0 --gain 0x08 --centre-error E``, with E the greatest error). Program the
centre to within 0.05 pixel when you read ``ROT_ANGLE`` or ``ROT_RATE`` or
keep ions dark for long at large rates.

With the centre right, the model's ``theta`` still strays about 2.2 times
further from the truth than the free-running float64 version's, at every
step: 6.27 against 2.85 mrad RMS over the 200 sequences above with E 0.
In the full study this shows at 0 and 0.05 rad a frame, where the centre
error adds little. The model holds its velocities to 1/256 pixel a frame,
and the float64 version does not.

Order acquisition and the search need species that the matcher tells apart.
At 1,000 photons the score windows of two species name their own species
in 99.9 % to 100 % of draws, all with the ``ACQUIRE`` margin of 500. With
three species it is 93.3 % to 98.9 %, of which 18.6 % to 68.5 % clear the
margin, and with four 70.8 % to 95.0 % and 0.0 % to 51.9 %
(``make rotate-study``). Few sites are then confirmed, and an exchange on
an unconfirmed site cannot be declared. Every exchange of two species is
declared.

Choosing the ROT_* values
^^^^^^^^^^^^^^^^^^^^^^^^^

``ROT_GAIN`` sets how fast ``omega`` takes up an error of ``ROT_STEP`` and
how much of each frame's noise reaches it. Its reset value 0x08 was chosen
by this study. With the centre right, on the first 200 main sequences,
``ROT_RATE`` meets its target on 150, 195, 181 and 145 sequences with
``ROT_GAIN`` 0x04, 0x08, 0x10 and 0x20 (the script of ``make
rotate-study`` with ``--sequences 200 --jumps 0 --aborts 0 --gain G
--centre-error 0``). Below 0x08 an error of 0.022 rad a frame at 2.0 rad
is not taken up in 100 frames, and above it the jitter and the position
noise of small crystals reach ``omega``. On the full study 0x08 meets the
target on 589 of 999 sequences (``make rotate-study``) and 0x20 on 348 of
1,000 (the script of ``make rotate-study`` with ``--gain 0x20``), 233 and
242 of 250 at 0 and 0.05 rad against 125 and 138. With 0x20 identity is kept
on 99.997 % of track-frames (108 missed) and 996 of 1,000 sequences keep
their rotation, and the exchange, jump and abort figures are those of
0x08.

The other reset values hold. No accepted frame of the main set of ``make
rotate-study`` has ``|delta|`` above 46.4 mrad (``ROT_LIMIT`` is 98.2 mrad), and the frame
that comes closest is at 2.0 rad a frame with the centre 0.48 pixel off. No
accepted frame has a residual above 0.872 px² a track (``ROT_RESIDUAL`` is
1 px²). That one is at 2.0 rad a frame with the centre 0.5 pixel off, so
do not lower the limit unless you program the centre closely. Every jump of 0.3 rad is
rejected in its first frame: 36 of 200 on the angle alone, 12 on both
tests and 152 on the residual alone, where Kuhn-Munkres gave the outer ions
their neighbours' tracks and the fitted angle is small. Both tests are
therefore needed. With ``ROT_COAST`` 3 every loss is declared in the third
rejected frame, one frame inside what the targets allow. The main set
rejects 15 frames, three in each of the five sequences that lost their
rotation. The study does not exercise ``ROT_MIN``, because it never darkens
more than a quarter of the ions of a crystal.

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
   * - ``clear_next``
     - The frame declared the rotation lost, so the next frame clears the
       tracks (rotating mode only)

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
always ready, the first record word leaves 472 cycles after the end beat is
taken and the last of the 102 words 573 cycles after it (``make
test-track.table``, test ``test_latency``).

The track table takes no ion beat from the end beat of a frame until the last
word of its record has been issued.
