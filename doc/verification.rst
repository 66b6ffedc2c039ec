Verification
============

The block is verified against one transaction-level reference model, written
from this specification by verifiers who did not read the RTL. The model
(``dv/model/pxt_model.py``) is bit-exact for conversion, detection, tracking,
the assignment, records, events, counters and the register file. Its own
checks (``dv/model/test_model.py``) compare it with independent
implementations: SciPy filters for the detector, a brute-force search of
order-preserving matchings for the assignment, and direct formulas for the
conversion and the PSF integral. The synthetic frames
(``dv/model/frames.py``) are made with NumPy at fixed named seeds: Gaussian
PSF width 1.2 to 2.0 pixels, 500 to 5,000 photons per ion and Poisson
background of 2 to 20 photons per pixel.

Every test runs with the bound checker modules of ``dv/checkers`` compiled
in. They carry the handshake rules of every valid/ready interface, the AXI4
write, AXI4-Stream and APB protocol rules, FIFO overflow and underflow, and
the frame invariants: one record or one counted overflow per accepted frame
in frame order, no bank written while a reader holds it, a watermark that
never goes back, and a partial, order-preserving matching in every
assignment. A failed assertion fails the run.

Running the tests
-----------------

``make test`` runs every row of ``dv/units/tests.list`` and
``dv/top/tests.list`` in parallel, each in its own folder under
``build/tests``, and the model checks under pytest. It then reads every
``results.xml`` and prints one line per testcase and a closing
``N passed, N failed, N skipped`` line. A missing or unreadable results file,
a simulator error, a time-out or a test module that no row runs is a
failure. ``make test-ID`` runs one row. ``PXT_SEED`` changes the simulator
seed, which is 1 by default, and every test draws its stimulus from fixed
named seeds of its own. A failing test that is listed in
:doc:`known_issues` is counted as skipped and printed as ``XFAIL``.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Row
     - Covers
   * - ``common.*``
     - FIFO at several depths and on RAM storage, skid buffer, reset
       synchronizer, single-port and 1R1W RAM wrappers in every mapping
   * - ``ingest.ingest``
     - Every malformed cause alone and at random, the frame after each abort,
       frame numbers, conversion and saturation codes, back-to-back frames,
       no free bank, commit capture at the last line, at an abort and while
       idle, enable, reset in mid-frame
   * - ``ingest.bypass``
     - Candidate to unfitted ion conversion and the matcher-side bank release
   * - ``store``
     - Random aligned and unaligned reads against a model, read and write
       collisions, watermark waits, an abort while a matcher read waits
       followed by two frames, bank alternation and release order, reset in
       mid-frame
   * - ``detect.unit``
     - Candidate lists bit-exact with a model on Poisson frames, edge and
       saturated ions, close pairs, plateaus, box widths 3 and 15, the
       128-candidate overflow, aborts, small windows and the 512x64 cycle
       count
   * - ``detect.edges``
     - Local maxima on the last column below zero, found with a negative
       threshold
   * - ``track.table``
     - Predictor update, coasting and loss, gates, new tracks, clears on mode
       and ion-count changes, ion overflow, aborted frames, random record
       streams with backpressure, and the 32 by 32 latency
   * - ``track.mutants``
     - One track driven past both ends of the position range in x and y,
       with saturated velocity
   * - ``track.review``
     - A coast limit of 255, which never loses a track
   * - ``assign.dp``
     - The dynamic program against a reference recurrence and a brute-force
       search, corner sizes 0 to 64, forbidden entries, and the cycle bound
   * - ``result``
     - Record addresses, ring wrap, ring full, write errors with slot reuse,
       AXI backpressure, a held result stream with merges and drops, reset in
       mid-burst
   * - ``result.review``
     - Record outcome in the cycle after the last response, errors on the
       first and last of nine bursts, late responses and a two-slot ring
   * - ``regs``
     - Reset values, every register, refusals, interrupt, counters, commit
       capture including the same-cycle cases, APB in and after reset

Top-level tests
---------------

Top-level tests drive ``pxt_top`` with a camera model that honours
``tready`` and inserts random gaps, an AXI memory with random ready, random
response latency and error injection, an APB driver that takes every address
from ``include/pxt_regs.h`` and a result-stream sink with random and long
backpressure. Records are read from the memory as ``RING_HEAD`` advances and
compared word for word with the model. Windows are 64x16 to 128x32 with 2 to
8 ions, except in the throughput run.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Row
     - Covers
   * - ``top.clean``
     - Linear chains of 4 and 8 ions over 32 frames, a 64-site record,
       saturated ions, crowded frames
   * - ``top.clean_random``
     - ``top.clean`` with every flop starting from a random value
   * - ``top.malformed``
     - Every malformed cause under backpressure, a random mix, frames while
       disabled, enable in mid-frame
   * - ``top.reset``
     - Reset in mid-frame, in mid-record and in mid-APB transfer, each
       followed by a pixel and an APB read in the first cycles after reset
   * - ``top.commit``
     - Commits of the ion count and of the window width while a frame is in
       flight
   * - ``top.ring``
     - Ring full then freed, write errors (SLVERR and DECERR) with slot reuse
   * - ``top.events``
     - Result stream held throughout and in long random holds
   * - ``top.tracking``
     - A dark ion that coasts while its neighbour stays, and one that is lost
   * - ``top.perf``
     - Record latency on 128x32 frames, and back-to-back 512x64 frames with
       ``tready`` high throughout
   * - ``top.regs``
     - Register access at the top level
   * - ``top.random``
     - Constrained-random regression over many frames with malformed frames,
       commits, and random backpressure on every port
   * - ``top.review``
     - One directed test per design-review case that the built units can show
       (see :doc:`design_review`)
   * - ``top.review_units_a``
     - A frame with more than 128 candidates that is then aborted, which must
       not count as a candidate overflow

Mutation testing
----------------

``dv/mutants/mutants.tsv`` lists deliberate test bugs. Each row is a one-line
fault in the unit RTL together with the test that must catch it, and it
exists only as a row: ``dv/mutants/mutants.py`` applies it to a copy of the
tree under ``build/mutants/<id>/``, never to the product, and no define or
switch turns one on. The first line of the table says so too.

The faults are drawn by ``mutants.py draw``. A candidate is a line of logic
in the drawn files (comments, declarations, loop headers and assertions are
left out) with one operator of a fixed list that applies to it:

* ``==`` and ``!=`` swapped
* ``<`` to ``<=`` and ``>`` to ``>=``
* ``+`` to ``-``
* ``&&`` to ``||`` and ``&`` to ``|``
* ``1'b1`` to ``1'b0``
* an ``if`` condition inverted

A line counts as control when the operator sits in an ``if`` or ``case``
condition or a ternary select, or when the statement drives a handshake,
state, flag, enable or counter. Every other line is data path. ``shuf``, with
a random source made from a fixed seed, orders the lines of each kind once
and then picks the operator of each drawn line. The main-path draw took 8
control and 7 data lines out of 820 candidate lines. The matcher, fitter,
Kuhn-Munkres, permutation-search and calibration units will add their rows
in a draw of their own. Rows are only ever added, and a row leaves the
table only when it does not build or its line is gone
(``mutants.py drop ID``).

.. list-table:: Columns of the mutant table
   :header-rows: 1
   :widths: 15 85

   * - Column
     - Meaning
   * - ``id``
     - Row name, also the name of the copy under ``build/mutants``
   * - ``kind``
     - ``control`` or ``data``
   * - ``file``, ``line``
     - Place of the fault
   * - ``op``
     - Operator of the list above
   * - ``old``, ``new``
     - The line before and after the fault
   * - ``test``
     - Row id of the catching test in ``dv/units/tests.list``
   * - ``status``
     - Result of the last run (see below)
   * - ``note``
     - Reason of a waiver

.. list-table:: Status of a row
   :header-rows: 1
   :widths: 15 85

   * - Status
     - Meaning
   * - ``killed``
     - The catching test failed: a testcase failed, a checker assertion
       fired or the testbench's cycle watchdog ended a testcase
   * - ``survived``
     - The catching test passed with the fault in place
   * - ``waived``
     - The fault cannot change any output, shown by an equivalence proof,
       and the note gives the reason (at most two of the 30 rows)
   * - ``build_error``
     - The copy did not compile, which is not a kill
   * - ``timeout``
     - The run went past its time limit, which is not a kill
   * - ``baseline_fail``
     - The catching test already fails without the fault
   * - ``stale``
     - The line no longer holds the old text

Run every row with::

   make mutants

Each catching test first runs once on an unmutated copy, and then every
mutant runs in its own copy, ``JOBS`` at a time. A run may take four times
as long as its baseline, and at least 120 s, before it counts as a time-out
(``MUTANT_TIMEOUT`` sets another limit in seconds). The target writes each
status back into the table, prints a closing
``mutants: N passed, N failed`` line and fails unless every row is killed
or waived. To run some rows only, name them::

   python3 dv/mutants/mutants.py run m03 m14

A mutant that survives gets a new directed test in its unit's folder, with
expected values from that unit's model, and its row then names that test.
When the fault cannot change any output, you prove the equivalence instead
and mark the row waived with the reason in the note column.

.. list-table:: Main-path rows, measured by ``make mutants``
   :header-rows: 1
   :widths: 70 30

   * - Result
     - Rows
   * - Drawn (8 control, 7 data)
     - 15
   * - Left the table because a bug fix rewrote the line
     - 1
   * - Killed at the last run
     - 14
   * - Survived at the last run
     - 0
   * - Waived
     - 0

Two rows survived at some point and got a new test. ``m14`` set the high
saturation value of a track position to zero, because no unit test drove a
track past the 20-bit range, and ``track.mutants`` now drives one track to
both ends of the range. ``m15`` survived once the detector decided its last
row in a separate set of compares, because the remaining faulty compare only
mattered on the last column, and ``detect.edges`` now finds local maxima on
the last column below zero. ``make mutants`` takes about 70 s with
``JOBS=8`` and about 2 minutes with ``JOBS=2``.

Planned tests
-------------

These cases belong to units that are not built yet. Each will become a test
when its unit lands. The rules they check are in :doc:`planned_units`.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Case
   * - Template matcher
     - Two equal ions of width 1.2 at (20, 20) and (23, 23) with 5x5
       templates: each candidate keeps its own peak, both ions are fitted,
       and with two species both get their own scores.
   * - Template matcher
     - Edge and saturated windows: masked sums give the same scores as a
       float model, and every candidate costs species x 7 x rows cycles.
   * - Fitter
     - 1, 2 and 32 ions in a chain at two-width spacing against the float64
       model, and 5,000 photons at width 1.2 on the window edge.
   * - Permutation search
     - Five sites confirmed A B A B A, ion 2 dark and ion 1 lost, with the
       survivors settled at -1.44, -0.45, 0.45 and 1.44: no reorder is
       declared in any frame.
   * - Permutation search
     - Swap (1, 2) then swap (2, 3) while the result stream is held: the
       sequencer receives both in order, or a merged reorder followed by the
       full confirmed order.
   * - Permutation search
     - A 2D track lost past its coast limit and a new ion of another species
       in its place: the new track acquires its species alone, and no
       reorder is declared. In linear mode, a site removed and one inserted
       leave an unchanged chain unreordered.
   * - Permutation search
     - 2D planted exchanges among isolated misreads: only the exchanges are
       declared, and species counts never change.
   * - Calibration fetch
     - A new window origin committed in the last row of a frame: row 0 of the
       next frame is calibrated with the maps at the new origin, also when
       the commit is captured at an abort.
   * - Bad-pixel list
     - Bad pixels at x = 100 and 101, runs longer than the look-ahead, and
       bad pixels at the row ends.

Not run yet
-----------

Line and branch coverage, the formal proofs and the gate-level runs are not
part of this tree yet, and :doc:`known_issues` lists them.
