Track table and assignment
==========================

The track table keeps up to 64 tracks. Each frame it predicts every track,
builds a cost for every pairing of a track with an ion of the frame, has the
assignment engine choose the pairing of least cost, updates the tracks and
writes the frame's record. In linear mode the tracks are sites of a chain
along x, and the assignment keeps the chain order. In 2D mode the assignment
is an exact Kuhn-Munkres solve, which is not built yet. Until then 2D frames
are assigned as in linear mode.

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
   * - Cost
     - unsigned 16 bits
     - Squared distance in 1/16 pixel squared, 0xFFFF forbidden

Frame steps
-----------

The track table takes a frame's ions between the frame's start and end beats.
A frame marked aborted is discarded with its ions. It keeps at most 64 ions,
the first 64 to arrive, and sets the ion overflow status of a frame that had
more. Live parameters (``TRACK_GAIN``, ``TRACK_COAST``, ``ASSIGN_SKIP`` and
the gate table) are sampled when the frame's start beat arrives.

1. Clear. If the frame's ``MODE`` or ``ION_COUNT`` differs from that of the
   previous frame processed, or it is the first frame after reset, every
   track is removed and the record's tracks-cleared status is set.

2. Predict. Each track's prediction is ``pred = sat20(pos + vel)`` per axis.

3. Sort. The ions are sorted by x, ties kept in arrival order. Ion ``j`` below
   is the j-th ion in this order.

4. Cost. For site ``i`` (the i-th track in chain order) and ion ``j``, with
   ``dx = ion.x - pred.x`` and ``dy = ion.y - pred.y`` in Q.8:

   .. code-block:: text

      cost(i, j) = min((dx*dx + dy*dy) >> 12, 0xFFFE)
      cost(i, j) = 0xFFFF   if cost(i, j) > GATE[i]

   The sum is computed exactly (up to 42 bits) before the shift.

5. Assign. The assignment engine finds the order-preserving matching of least
   total cost (see `Dynamic program`_).

6. Update. For a matched site, with ``r = meas - pred`` per axis:

   .. code-block:: text

      pos = sat20(pred + ((ALPHA * r + 128) >>> 8))
      vel = sat16(vel + ((BETA * r + 128) >>> 8))
      coast = 0

   An unmatched site coasts: ``pos = pred``, ``vel`` is kept and its coast
   count rises by one. A site whose coast count then exceeds ``COAST_LIMIT``
   is lost. It is removed, an ion-lost event with its site index (before
   removal) is sent and ``CNT_IONS_LOST`` rises.

7. New tracks. Unmatched ions, in sorted order, start new tracks with
   ``pos = meas``, ``vel = 0`` and the new flag while fewer than
   ``ION_COUNT`` tracks are held.

8. Reorder sites. The surviving tracks, in their previous site order, and the
   new tracks, in sorted order, are merged by their updated x position into
   the new site order, as two sorted lists are merged. The survivors keep
   their relative order even where coasting has moved them out of x order,
   and on equal x a surviving track comes first.

9. Record. The record holds one entry per site ``0`` to ``ION_COUNT - 1``
   (see :doc:`interface`, Record format). The reported position is the
   updated track position clamped to ``0`` to ``WIDTH * 256 - 1`` in x and
   ``0`` to ``HEIGHT * 256 - 1`` in y. A matched entry takes species, best
   score, margin and the unfitted, converged and clipped flags from its ion.
   The present flag is set for a site that has an ion in this frame (matched
   or new), the new flag only in the frame in which the track starts, and
   the coasting flag for a site without an ion. A coasting entry keeps its
   last species and has zero scores and no unfitted, converged or clipped
   flag. Ion-lost events are raised in increasing site order with the number
   of the frame being processed, before that frame's frame-done event. With
   no tracks held the total cost is ``D(0, N) = N * SKIP_ION``.

When a site is removed or inserted, every later site is renumbered. The
permutation search, once built, receives each removal and insertion so that
it moves its confirmed species with the sites, and a new site acquires its
species on its own without a global clear.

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
``(S, N)`` and follows the chosen step back to ``(0, 0)``, matching site
``i-1`` with ion ``j-1`` on every M step. The result is a partial matching in
which no site and no ion is used twice, the matched pairs keep the chain
order, and the total cost ``D(S, N)`` is least among all such matchings. Sums
are 24 bits wide and never overflow at 64 by 64.

The engine takes the costs as one row of 64 per site, computes one DP row per
step with a parallel prefix over the ions, stores two decision bits per cell
in its decision RAM and traces back one step per cycle. For ``S`` sites and
``N`` ions it finishes within ``8 * S + S + N + 16`` cycles of its last cost
row.
