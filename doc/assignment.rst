Kuhn-Munkres assignment
=======================

In 2D mode the assignment engine ``pxt_assign`` pairs tracks with ions by an
exact Kuhn-Munkres (Hungarian) solve. The tracks are the sites of the job,
taken in site order, and the ions are the frame's ions in sorted order. The
engine finds a pairing of least total cost with no order constraint, using
the same skip costs as the linear dynamic program. A job whose ``linear`` bit
is set runs the dynamic program of :doc:`tracking` instead.

Everything in this chapter is bit exact. If you model the procedure as
written, your model gives the same match beats as the hardware.

Ports
-----

The engine uses the ports, the job, the cost rows and the match beats of
:doc:`tracking` (Assignment interface), in the ``clk`` domain with the types
of ``pxt_pkg``. The 2D mode adds no port.

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - Signal
     - Dir
     - Description
   * - ``track_assign_job_valid``, ``_ready``, ``_job``
     - in/out
     - One job (``pxt_assign_job_t``) with ``sites`` (S), ``ions`` (N), both
       skip costs and ``linear``, which is 0 in 2D mode
   * - ``track_assign_cost_valid``, ``_ready``, ``_cost``
     - in/out
     - One cost row per site, in site order (``pxt_cost_row_t``)
   * - ``assign_track_match_valid``, ``_ready``, ``_match``
     - out/in
     - One match beat per site, in site order (``pxt_match_t``)

The job is taken only when the engine is idle, and no job is taken while
``rst_n`` is low. Cost rows can be offered at any rate and are taken while
the solve runs. A job with ``S = 0`` takes no
cost rows and is answered by the single beat for site 0 with ``matched = 0``
and ``last = 1``, as in linear mode.

Objective
---------

With ``ss = SKIP_SITE``, ``si = SKIP_ION`` and ``c(i, j)`` the cost of site
``i`` and ion ``j``, the engine chooses a partial matching ``M`` of sites to
ions that minimises

.. code-block:: text

   total(M) = sum of c(i, j) over (i, j) in M
            + ss * (S - |M|)
            + si * (N - |M|)

No site and no ion appears twice in ``M``, and no pair of cost 0xFFFF is in
``M``. This is the linear objective without the order constraint. The total
fits in 24 bits, like ``D(S, N)``.

Square problem
~~~~~~~~~~~~~~

The engine solves a square problem of size ``n = max(S, N)`` with the
threshold ``T = ss + si`` (17 bits). Its entries are:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Row
     - Column
     - Entry ``a(i, j)``
   * - Site, ``i < S``
     - Ion, ``j < N``
     - ``T`` when ``c(i, j)`` is 0xFFFF or ``c(i, j) >= T``, otherwise
       ``c(i, j)``
   * - Site, ``i < S``
     - Padding, ``N <= j < n``
     - ``ss``
   * - Padding, ``S <= i < n``
     - Ion, ``j < N``
     - ``si``

Padding rows exist only when ``N > S`` and padding columns only when
``S > N``, so no entry has both. A site-ion pair of the solved permutation is
reported as matched when its entry is below ``T``. Every other site is
reported unmatched, including a site whose pair has ``c(i, j) = T``, which
costs the same either way.

The square optimum equals the least ``total(M)``, for these reasons. Take
the case ``N >= S`` (the other case is symmetric, with padding columns at
``ss``). A permutation ``P`` of the square problem places the ``N - S``
padding rows on ions and each site on an ion. Let ``K`` be the site pairs of
``P`` whose entry is below ``T``. Every other site pair has entry ``T = ss +
si``, so

.. code-block:: text

   cost(P) = sum over K of c + (S - |K|) * (ss + si) + (N - S) * si
           = sum over K of c + ss * (S - |K|) + si * (N - |K|)
           = total(K)

``K`` is a valid partial matching, because a forbidden pair has entry ``T``
and so is not in ``K``. Conversely, any valid matching ``M`` extends to a
permutation ``P`` by pairing its unmatched sites with unmatched ions in any
way and placing the padding rows on the rest. Each pair of ``M`` has entry
``min(c, T) <= c`` and each added site pair has entry at most ``T``, so
``cost(P) <= total(M)``. Hence the least ``cost(P)`` is the least
``total(M)``, and the reported ``K`` of the optimal ``P`` reaches it.

Procedure
---------

The engine inserts the square problem's rows one at a time, in the order
``0, 1, ..., n-1``, and runs one shortest augmenting path search for each
row (the Jonker-Volgenant form of the Hungarian method). It keeps a
potential ``u(i)`` per row and ``v(j)`` per column, both 0 at the start of
the job, and the row ``p(j)`` held by each column, which is empty at the
start.

Insertion of row ``r``:

1. Scan row ``r`` at distance ``d = 0``. A scan of row ``i`` at distance
   ``d`` sets, for every column ``j < n`` that is not marked used,

   .. code-block:: text

      t(j) = d + a(i, j) - u(i) - v(j)
      dist(j), via(j) = t(j), i     if the scan is the first of the insertion
                                    or t(j) < dist(j)

2. Choose the column ``j1`` that is not used and has the least ``dist``.
   Among equal distances an empty column (``p(j1)`` empty) is preferred,
   and then the lowest column index.

3. If ``p(j1)`` is empty, go to step 5.

4. Mark ``j1`` used, scan row ``p(j1)`` at distance ``dist(j1)`` and go to
   step 2.

5. With ``d* = dist(j1)``, update the potentials and augment:

   .. code-block:: text

      v(j) = v(j) - (d* - dist(j))     for every used column j
      u(r) = u(r) + d*
      u(p(j)) = u(p(j)) + (d* - dist(j))   for every used column j

   Then, from ``j = j1``, set ``p(j) = via(j)`` along the path of columns
   through which ``via(j)`` was reached, back to row ``r``. The used marks are
   cleared.

Distances are held saturated at 2^18 - 1. Every entry is at most
0x1FFFE and an empty column keeps ``v = 0``, so ``d*`` is at most 0x1FFFE
and saturation does not change a choice. Potentials are signed and 25 bits
wide, and ``u`` and ``-v`` stay at or below ``64 * 0x1FFFE``.

After row ``n - 1`` the columns ``p`` form a permutation of least cost. The
answer for site ``i`` is the column ``j`` with ``p(j) = i``. The beat carries
``matched = 1`` and ``ion = j`` when ``j < N`` and ``a(i, j) < T``, and
``matched = 0`` and ``ion = 0`` otherwise.

Ties
~~~~

When several permutations reach the least cost, the answer is the one that
the procedure above produces, with its tie rule in step 2. It need not be
the linear mode's answer for the same costs, and it need not keep the chain
order. A testbench that has no model of the procedure can compare the total
cost alone, which is unique.

Hardware
--------

The engine stores the cost rows in its cost RAM as they arrive. In 2D mode
each stored entry is the 16-bit code of ``a(i, j)``, in which 0xFFFF stands
for ``T``. A read returns a full row of 64 codes, and padding rows are made
from ``si`` without a read.

Row insertion ``r`` starts as soon as row ``r`` is stored, so the solve runs
while later rows arrive. A scan is a pipeline of four cycles.

.. list-table:: Scan pipeline
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Work
   * - 1
     - The chosen column ``j1``, its distance and its row are registered,
       and the cost RAM reads that row. The row's potential is read, and
       ``v(j1)`` and ``u(p(j1))`` take their share of the final update.
   * - 2
     - The RAM output is registered.
   * - 3
     - All 64 columns form ``t(j)``, compare it with ``dist(j)`` and update
       ``dist``, ``via`` and their path in parallel.
   * - 4
     - The first half of the argmin tree reduces the 64 columns to 8. The
       second half picks one of the 8 and drives the RAM address of the next
       scan's cycle 1.

The final potential update and the augmentation take one cycle, in parallel
over all columns, and overlap cycle 1 of the next row's first scan, so one
insertion follows another without a gap. Each column keeps the set of
columns on its path as a 64-bit mask, so the augmentation does not step
along the path.

Both halves of the argmin tree compare groups of entries all at once
(four, then two, in the first half and eight in the second), which keeps
each half within one comparator delay or two. The column sums and compares,
and the sums of the linear dynamic program, use parallel-prefix adders
written out in ``pxt_assign_pkg``.

Cycle bound
~~~~~~~~~~~

Insertion of row ``r`` scans at most ``r + 1`` rows, because every scan but
the first reaches a column already held, and there are ``r`` of them. A job
of size ``n`` therefore scans at most ``n(n+1)/2`` rows, 2,080 for ``n =
64``.

.. list-table:: Cycles of a 2D job, match ready held high
   :header-rows: 1
   :widths: 45 55

   * - Part
     - Cycles
   * - One scan
     - 4
   * - Match beats
     - ``S``, one a cycle
   * - Last match beat after the last cost row
     - At most ``2 * n * (n + 1) + S + 12`` for ``S >= 1``, 2 for ``S = 0``

For ``n = S = 64`` the bound is 8,396 cycles. Costs such as ``c(i, j) = i *
j`` reach the 2,080 scans. When each track has one near ion of its own, as
in a tracked crystal, and when every pair is forbidden, each insertion scans
one row, 64 in all, because an empty column wins a tie.

RAMs and registers
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - RAM
     - Size
     - Use
   * - Cost RAM
     - 64 x 1,024 bits
     - One row of 64 codes per site, shared with linear mode
   * - Decision RAM
     - 64 x 128 bits
     - Linear mode only

Potentials, distances, the registered cost row and the path masks are
flops, because all 64 columns are read and written in every scan.

Checks
------

The bound checker ``pxt_assign_chk`` checks both modes on every job. It
fails a run when a site or an ion is matched twice in one answer, when a
matched ion is at or above ``N``, when an unmatched beat names an ion other
than 0, when a beat is out of site order or ``last`` is wrong, and when a
beat comes before the job's last cost row. In
linear mode it also fails a run when the matched ions do not rise with the
site index.
