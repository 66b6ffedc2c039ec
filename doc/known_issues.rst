Known issues
============

This list holds every failing test, missed target, unbuilt feature and known
weakness of the block. ``make test`` counts a failure of a test listed in the
first table as skipped (printed ``XFAIL``) and prints ``XPASS`` when such a
test passes, so that its row can be removed. The first column of that table
is the test id as the results checker prints it: a row id of a tests list,
or ``ID::testcase`` for one testcase.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 35 65

   * - Test id
     - Reason
   * - ``top.cal::sof_with_last_on_failed_row``
     - A frame whose first pixel carries both ``tuser`` and ``tlast`` on a
       row whose calibration read failed. The calibration error event leaves
       before the short-line event, while the ingest chapter raises the
       short-line event first. The counters agree with the model.

.. list-table:: Features not built
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Effect
   * - Place and route, gate-level simulation, equivalence of the new units
     - Not run. Synthesis of each unit and of the whole design is
       documented in :doc:`synthesis`. The block is about 980,000 cells,
       far past the size at which the release flow takes units at reduced
       sizes, and that set-up does not exist yet.
   * - Coverage in CI
     - ``make coverage`` (lines 99.2%, branches 97.6% over the units, see
       :doc:`verification`, Coverage) took about 53 minutes on a loaded
       eight-core machine, past the half-hour aim of CI, so CI does not run
       it. Its last run did not finish three top-level rows on Verilator
       (``top.clean``, ``top.clean_random`` and ``top.order`` ran out of
       time), and the row time limits have been raised since without a new
       run. The test plan's cover points are not collected, because no
       checker carries a ``cover`` property yet.
   * - Formal proofs of the new units
     - ``make formal`` proves the FIFO, skid buffer, frame store and result
       writer control. The matcher, fitter, Kuhn-Munkres solver,
       permutation search and calibration fetch are checked by simulation
       and their bound checkers only.

.. list-table:: Missed targets and weaknesses
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Fitter rounds at two-width spacing
     - The specified rounds subtract each neighbour's model at its previous
       round's parameters. On a 32-ion chain at two-width spacing (width
       1.2, 2,500 photons, background 10) the float64 model's RMS error in x
       against truth grows from 0.18 pixel after one round to 0.59 after two
       and 1.11 after four, and a 0.002 pixel difference per round grows to
       0.017 to 0.053 pixel after four rounds. The fitter still agrees with
       the model there, but the accuracy target compares against the model
       and cannot show the loss. A damped or Gauss-Seidel update would need
       a change of the algorithm.
   * - Fitter size
     - The fitter is about 538,000 cells, more than the rest of the block
       together. Its solver accepts one system per cycle although one
       arrives at most every five cycles, so a time-shared solver would cut
       most of it. The log-depth adders that closed its timing added about
       a third of its cells.
   * - Thin timing margin of the full design
     - ``make synth-pxt_top`` meets 3.0 ns with an ideal-clock slack of
       9 ps and a layout estimate of 81 ps (see :doc:`synthesis`). The worst
       path lies in the fitter's solver.
   * - Fitter ranges and tests
     - Six neighbour models at the amplitude limit over one valid pixel can
       exceed the residual range, where the float64 model does not
       saturate. No test reaches it. The shape-energy limit of 1/16 that
       marks a window singular was set from one ill-conditioned window and
       not from a sweep. ``fit.unit`` has no ion with a negative starting
       amplitude, which is how a signed-compare fault reached the top-level
       tests before it was fixed.
   * - CI run time
     - ``make check`` took about 36 to 40 minutes on a clean clone with eight cores,
       past the half-hour aim. The longest rows are ``top.random`` (about
       600 s), ``top.order`` (about 470 s) and ``top.review`` (about 450 s),
       and the mutant step takes 12 to 16 minutes, most of it in
       ``top.cal`` runs.
   * - Detector tail with a crowded last row
     - The detector ends 11 rows of ``WIDTH / 2`` cycles plus 49 cycles
       after the last pixel (2,865 cycles at 512 pixels wide, measured by
       ``make test-detect.unit``). Candidates on the last row leave one a
       cycle after that, so a last row with more than 11 candidates ends
       more than 64 cycles past the 11 rows, at most 181.
   * - Mutation testing
     - The table holds 29 rows, one short of the 30 asked for: a main-path
       row left when a bug fix rewrote its line, and a fitter row did not
       build. Four of the seven main-path control rows invert a reset branch,
       which every test catches, and later draws leave reset branches out of
       the pool. Row ``m26`` is waived as equivalent by reading the line, with
       no equivalence run. The draws of the new units were run once before
       the table was committed.
   * - Ring reprogramming
     - ``RING_BASE`` and ``RING_SLOTS`` are refused only while ``ENABLE`` is
       1. Records of frames still in flight after ``ENABLE`` is cleared are
       not tracked, so software must wait for them before it moves the ring.
   * - Unwritten template coefficients
     - The template table is not reset, so reading a coefficient that was
       never written returns an undefined value, which is unknown in
       simulation and trips the APB checker's known-data rule. Tests read
       only written coefficients.
   * - Held reorder events
     - The permutation chapter does not state the merged count of a reorder
       held by the search for one declaration (the design sends 0), nor that
       a held reorder standing for two or more declarations owes an
       order-report series (the design sends one).
   * - Calibration corner rules
     - The ingest chapter does not state that a short line revealed by the
       first pixel of a failed row counts no calibration error, nor that the
       bad-pixel replacement treats an abort like the end of the row. The
       design and the model agree on both.
