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
   * - (none)
     - No test is known to fail.

.. list-table:: Features not built
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Effect until it is built
   * - Template matcher
     - Candidates reach the track table as unfitted ions at integer
       positions with species 0 and zero scores. ``MATCH_THRESHOLD`` has no
       effect and the template table range answers every access with
       ``pslverr``.
   * - Fitter
     - Positions are integer pixels. ``SH_PSF``, ``FIT_ITERS`` and
       ``FIT_CONVERGE`` have no effect, and the converged, clipped and
       crowded flags stay 0.
   * - Kuhn-Munkres assignment for 2D mode
     - 2D frames are assigned by the linear-mode dynamic program along x.
   * - Permutation search and order acquisition
     - No order-acquired, reorder or order-report event is sent, header word
       2 is zero, and ``ACQUIRE``, ``REORDER`` and ``CNT_REORDERS`` have no
       effect.
   * - Calibration map fetch and bad-pixel list
     - The AXI4 read channel stays idle, ``CAL_CTRL.MAP_ENABLE`` and
       ``SH_WIN_ORIGIN`` have no effect, and no calibration error can occur.
   * - Place and route, gate-level simulation
     - Not run. Synthesis of each unit is documented in :doc:`synthesis`.
   * - Coverage in CI
     - ``make coverage`` runs outside CI because of its run time (see
       :doc:`verification`, Coverage). The proofs of ``make formal`` run in
       CI.

.. list-table:: Missed targets and weaknesses
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Detector tail with a crowded last row
     - The detector ends 11 rows of ``WIDTH / 2`` cycles plus 49 cycles
       after the last pixel (2,865 cycles at 512 pixels wide, measured by
       ``make test-detect.unit``). Candidates on the last row leave one a
       cycle after that, so a last row with more than 11 candidates ends
       more than 64 cycles past the 11 rows, at most 181.
   * - Position accuracy, 32-ion latency with the matcher and fitter, 2D
       throughput with 64 ions, reorder detection
     - Not measurable until the matcher, fitter, Kuhn-Munkres solver and
       permutation search are built.
   * - Mutation testing
     - The main-path draw holds 14 rows, because the line of one row was
       rewritten by a bug fix and the row left the table. Four of the seven
       control rows invert a reset branch, which every test catches, so they
       exercise the tests less than the other rows. The other units will add
       their rows with their own draws.
   * - Marginal path of the full design
     - ``make synth-pxt_top`` reports an ideal-clock slack of -167 ps on the
       prefix step of the assignment row engine (level select, three-operand
       sum and compare in one cycle). The layout estimate is met (17 ps) and a
       build for speed would have 1,351 ps to spare, so the block meets
       3.0 ns by the synthesis verdict. Splitting the step into two cycles
       would remove the path at the cost of doubling the row time.
   * - Ring reprogramming
     - ``RING_BASE`` and ``RING_SLOTS`` are refused only while ``ENABLE`` is
       1. Records of frames still in flight after ``ENABLE`` is cleared are
       not tracked, so software must wait for them before it moves the ring.
