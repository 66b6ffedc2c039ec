Permutation search and order acquisition
========================================

The permutation search keeps the confirmed species order of the crystal. Each
frame it takes one beat per site from the track table, scores a set of
hypotheses against the per-site template scores, keeps the best and the
runner-up, and declares a reorder when the same hypothesis beats the
confirmed order by a margin in enough consecutive frames. Sites that have no
confirmed species yet acquire one on their own. The answer goes back to the
track table, which puts it in the frame's record, and the events go to the
result writer.

In linear mode a site is a position in the chain. In 2D mode the same word
means a track, and the hypotheses are exchanges of species between tracks.
Everything in this chapter is bit exact.

Ports
-----

The search is ``pxt_perm``. All ports are in the ``clk`` domain. The types
are in ``pxt_perm_pkg`` and ``pxt_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - Signal
     - Dir
     - Description
   * - ``track_perm_job_valid``, ``_ready``, ``_job``
     - in/out
     - One job per processed frame (``pxt_perm_job_t``)
   * - ``track_perm_site_valid``, ``_ready``, ``_site``
     - in/out
     - One beat per site of the job, in site order (``pxt_perm_site_t``)
   * - ``perm_track_answer_valid``, ``_ready``, ``_answer``
     - out/in
     - One answer per job (``pxt_perm_answer_t``)
   * - ``perm_result_event_valid``, ``_event``
     - out
     - Order-acquired and reorder events, one-cycle valid, never stalled
   * - ``perm_result_report_valid``, ``_ready``, ``_report``
     - out/in
     - Order-report events, held until taken
   * - ``result_perm_reorder_merged``
     - in
     - One-cycle pulse: a reorder event of the search went into a pending
       register of the event queue
   * - ``perm_count_reorder``, ``perm_count_order_acquired``
     - out
     - One-cycle counter increments (``pxt_count_inc_t.reorder`` and
       ``.order_acquired``), also the interrupt status sources

Job and site beats
~~~~~~~~~~~~~~~~~~

The track table sends the job after step 8 of its frame (see
:doc:`tracking`), then one beat for each of the ``S`` sites held after the
merge, and waits for the answer before it writes the record. A job with
``S = 0`` has no site beats.

.. list-table:: Job
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Meaning
   * - ``frame_num``
     - Frame number, used in the events
   * - ``mode``
     - Linear or 2D
   * - ``clear``
     - The track table cleared its tracks in step 1 of this frame
   * - ``sites``
     - ``S``, the sites held after the merge
   * - ``acquire_margin``, ``acquire_frames``
     - ``ACQUIRE`` as the track table sampled it at the frame's start beat
   * - ``reorder_margin``, ``reorder_frames``
     - ``REORDER``, sampled at the same point

.. list-table:: Site beat
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Meaning
   * - ``site``
     - Site index after the merge, 0 to ``S - 1``
   * - ``origin``, ``fresh``
     - The site index the track had in the previous processed frame, or
       ``fresh`` for a track started in step 7
   * - ``present``
     - The site had a measured ion in this frame (matched or new)
   * - ``species``, ``margin``
     - The ion's best species and its margin to the runner-up species
       (unsigned Q1.15), 0 when not present
   * - ``scores``
     - The ion's four per-species template scores, signed Q1.15, 0 when not
       present
   * - ``last``
     - Set on site ``S - 1``

The ``origin`` field is how the track table reports site removals and
insertions. A lost site has no beat, and every later site names its old
index, so you can rebuild every removal and insertion from the beats.

Confirmed order
---------------

The search holds one entry per site, ``e[i] = (conf[i], c[i])``, where
``conf`` tells whether the site has a confirmed species and ``c`` is that
species (0 when ``conf`` is 0). Beside it, each site has an acquisition state
``(a[i], n[i])``: the species being acquired and its count of consecutive
frames, 0 to 15. Reset leaves every entry unconfirmed with ``n = 0``.

A frame is processed in these steps, in this order.

1. Clear. If ``clear`` is set, every entry becomes unconfirmed, every ``n``
   becomes 0, the streak (see step 5) becomes 0 and the previous best code
   becomes 0.

2. Site edits. The new entry and acquisition state of site ``i`` are those
   of site ``origin`` of the previous frame, or unconfirmed with ``n = 0``
   for a fresh site. The frame has a site edit when ``S`` differs from the
   previous frame's site count, or any site is fresh, or any ``origin``
   differs from ``site``.

3. Terms. For site ``i`` and species ``s``:

   .. code-block:: text

      m(i, s) = max(score(i, s), 0)   if conf[i] and present[i]
      m(i, s) = 0                     otherwise

   The term of placing entry ``e`` at site ``i`` is ``m(i, e.c)`` when
   ``e.conf`` is 1 and 0 otherwise. A site that has not acquired its species,
   or that coasts, therefore scores zero for every entry. The score of an
   order ``h`` is the sum of the terms of ``h[i]`` at every site ``i``.
   Negative template scores are clamped to zero so that placing an
   unconfirmed entry on a site never gains.

4. Hypotheses and gains. Every hypothesis in `Hypotheses`_ is scored. Its
   gain is its score minus the score of the confirmed order, exactly, as a
   signed integer (at most 24 bits). The best and the runner-up are chosen
   as in `Best and runner-up`_.

5. Reorder rule. The best hypothesis qualifies when it is eligible and its
   gain is greater than ``REORDER`` margin (unsigned, so a margin of 0 means
   any positive gain). Then:

   .. code-block:: text

      if qualifies and streak > 0 and code == previous best code
            and no site edit and not clear:     streak = min(streak + 1, 15)
      else if qualifies:                        streak = 1
      else:                                     streak = 0
      previous best code = code of this frame's best

   When ``streak >= max(REORDER frames, 1)`` a reorder is declared: the
   entries become those of the best hypothesis, the streak becomes 0, a
   reorder event is raised and ``perm_count_reorder`` pulses. At most one
   reorder is declared per frame.

6. Acquisition. For every site whose entry is unconfirmed after step 5:

   .. code-block:: text

      if present[i] and margin(i) >= ACQUIRE margin:
          if n[i] > 0 and a[i] == species(i):  n[i] = min(n[i] + 1, 15)
          else:                                a[i] = species(i), n[i] = 1
      else:                                    n[i] = 0
      if n[i] >= max(ACQUIRE frames, 1):       conf[i] = 1, c[i] = a[i], n[i] = 0

   Every site that is confirmed after step 5 gets ``n = 0``. When one or more sites acquire in a
   frame, one order-acquired event is raised for the frame and
   ``perm_count_order_acquired`` pulses once. Acquisition never raises a
   reorder event.

A site acquired in step 6 scores from the next frame on. The answer and the
events describe the state after step 6.

Hypotheses
----------

Each hypothesis has a 27-bit code: bits [26:24] kind, [23:18] ``a``,
[17:12] ``b``, [11:6] ``c``, [5:0] ``d``. Unused index fields are 0. The
tables give ``h``, the hypothesis entries, for the sites it changes. Every
other site keeps its entry.

.. list-table:: Linear mode, ``S`` sites
   :header-rows: 1
   :widths: 8 18 30 44

   * - Kind
     - Name
     - Exists for
     - Entries
   * - 1
     - Swap
     - ``a`` = 0 to ``S - 2``
     - ``h[a] = e[a+1]``, ``h[a+1] = e[a]``
   * - 2
     - Double swap
     - ``0 <= a``, ``a + 2 <= b <= S - 2``
     - Swap at ``a`` and swap at ``b``
   * - 3
     - Rotate left
     - ``a`` = 0 to ``S - 3``
     - ``h[a], h[a+1], h[a+2] = e[a+1], e[a+2], e[a]``
   * - 4
     - Rotate right
     - ``a`` = 0 to ``S - 3``
     - ``h[a], h[a+1], h[a+2] = e[a+2], e[a], e[a+1]``
   * - 5
     - Loss
     - ``a`` = 0 to ``S - 1``
     - ``h[i] = e[i+1]`` for ``a <= i < S - 1``, ``h[S-1]`` unconfirmed

Two overlapping adjacent swaps give the two rotations, and two disjoint ones
the double swap. A swap of two equal entries is still a hypothesis, with a
gain of 0.

In 2D mode the candidates are the sites with ``conf``, ``present`` and
``species != c``. Each has the gain ``m(i, species) - m(i, c[i])``. The
eight candidates of highest gain are kept (on equal gain the lower site
index), and the hypotheses are:

.. list-table:: 2D mode
   :header-rows: 1
   :widths: 8 22 70

   * - Kind
     - Name
     - Entries
   * - 6
     - Exchange
     - Candidates ``a < b``: ``h[a] = e[b]``, ``h[b] = e[a]``
   * - 7
     - Double exchange
     - Disjoint candidate pairs ``a < b`` and ``c < d`` with ``a < c``:
       both exchanges

With ``k`` candidates there are ``k(k-1)/2`` exchanges and
``3 * C(k, 4)`` double exchanges, at most 28 and 210. One candidate forms
no hypothesis, and species counts never change.

Eligibility
~~~~~~~~~~~

A hypothesis of kind 1 to 4 is eligible only when every site whose entry it
changes (``h[i] != e[i]``, comparing ``conf`` and ``c``) has ``present``
set. Kinds 5 to 7 are always eligible (2D candidates are present by
definition). Ineligible hypotheses are still scored and can be best or
runner-up, but an ineligible best never qualifies in step 5. Because a
coasting site scores zero, a swap of a dark coasting ion with a lost
neighbour can win every frame, and this rule keeps it from being declared.

Best and runner-up
~~~~~~~~~~~~~~~~~~

Hypotheses are ranked by gain, higher first, and on equal gain by code,
lower first. The best is the first in that ranking and the runner-up the
second. When there is no hypothesis, or only one, the missing places are
reported as code 0 with gain 0 and not eligible.

Answer and record
-----------------

The answer carries header words 2 and 3 of the record and, per site, the
confirmed flag and species after step 6. The track table writes them as
given in :doc:`interface` (Record format).

.. list-table:: Header words 2 and 3
   :header-rows: 1
   :widths: 10 12 78

   * - Word
     - Bits
     - Field
   * - 2
     - 26:0
     - Best hypothesis code
   * - 2
     - 27
     - Best is eligible
   * - 2
     - 31:28
     - Streak after step 5 (the value that triggered a declaration, before
       it returns to 0)
   * - 2
     - 55:32
     - Best gain, signed
   * - 2
     - 56
     - Reorder declared in this frame
   * - 2
     - 57
     - One or more sites acquired in this frame
   * - 3
     - 26:0
     - Runner-up code
   * - 3
     - 55:32
     - Runner-up gain, signed
   * - 3
     - 62:56
     - Sites confirmed after step 6

Events
------

Events use the format in :doc:`interface` (Events). The frame number is the
job's.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Kind
     - Payload
   * - Order acquired
     - [6:0] sites acquired in this frame, [14:8] sites confirmed after the
       frame, [22:16] ``S``
   * - Reorder
     - [23:21] kind, [20:15] ``a``, [14:9] ``b``, [8:3] ``c`` of the
       declared code. The ``d`` of a double exchange does not fit and is
       given by the order report that follows it.
   * - Order report
     - Report ``r`` of a series covers sites ``6r`` to ``6r + 5``. Bits
       [3j+2:3j] hold site ``6r + j``: bit ``3j+2`` confirmed, bits
       ``3j+1:3j`` species (0 past the last site). [21:18] ``r``, [22] last
       report of the series.

When a reorder event is raised in the same frame as an order-acquired
event, the reorder event is raised first.

Order-report series
~~~~~~~~~~~~~~~~~~~

A series is owed after a reorder event that went into a pending register of
the event queue (the queue answers with ``result_perm_reorder_merged``),
and after every declared double exchange. The series describes the confirmed
order of the ``S`` sites at the end of the frame of that reorder, in
``ceil(S / 6)`` reports numbered from 0 (one report when ``S = 0``). Its frame
number is that of the reorder.

The series leaves before any further reorder event of the search. A reorder
declared while a series is owed or under way waits in the search's own hold
register with the confirmed order of its frame. A second one declared
meanwhile merges into the hold register the way a pending register merges
(latest payload, order and frame number, count of events), and
``perm_count_reorder`` still pulses at each declaration. The held event is
raised when the series is complete.

.. list-table:: Held reorder when raised
   :header-rows: 1
   :widths: 30 25 45

   * - Declarations held
     - Merged count
     - Series owed
   * - One
     - 0
     - Only for a double exchange, or when the queue merges it
   * - Two to 15
     - The number held
     - Always
   * - More than 15
     - 15
     - Always

A held event that stands for one declaration is raised exactly like a
reorder raised at once, because its payload describes the reorder in full
and you can apply it to the order of the last series. A held event that
stands for two or more declarations owes a series of its own, because the
earlier reorders it replaces cannot be rebuilt from its payload. That series
describes the order at the end of the frame of the latest declaration held.

Order reports are never merged and never dropped. The event queue takes a
report only in a cycle in which it can write it straight into the queue
behind every event raised before it: no pending register is occupied, no
event raised in the previous cycle goes to a pending register, and the
queue has a free entry after those events. Otherwise ``ready`` stays low and
the report waits in the search. A held result stream therefore delays the
series but cannot merge or lose a report, and the track table and the rest
of the frame pipeline keep running.

Timing
------

The search takes one site beat per cycle. After the last beat it forms the
per-site terms one site a cycle and then streams hypotheses through eight
lanes into a ranking tree. A linear job of ``S`` sites issues one cycle per
site for the swaps, rotations and losses, and one cycle per ``(a, g)`` step
for the double swaps, where ``g`` is a group of eight ``b`` values. A 2D job
collects its candidates while the beats arrive, computes its 28 exchange
gains one a cycle and issues its 238 hypothesis slots in 30 cycles.

.. list-table:: Cycles from the last site beat to the answer
   :header-rows: 1
   :widths: 40 60

   * - Job
     - Cycles
   * - Linear, ``S`` sites
     - At most ``2 * S + G(S) + 24``
   * - 2D
     - At most ``S + 70``
   * - ``S = 0``
     - At most 4

``G(S)`` is the number of double-swap steps, the sum over ``a = 0`` to
``S - 4`` of ``floor((S - 2) / 8) - floor((a + 2) / 8) + 1``, and 0 for
``S < 4``.

Reset
-----

Reset clears every entry and acquisition state, the streak, the previous
best code, the hold register and any owed series. A job in progress and a
report waiting to be taken are discarded.
