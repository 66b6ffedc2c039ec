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
   * - ``fit.rounds::test_rounds_against_truth``
     - On the 5 x 4 crystal at three widths spacing and width 1.2, the RMS
       error against the truth rises from 0.2724 pixel after round 1 to
       0.2805 after round 4, 2.05 standard errors, where the row allows 2.
       Most ions of that crystal are crowded and keep their round-1 fit, and
       the others settle against those fits. ``make fit-study`` predicts the
       rise (0.2906 to 0.2980 pixel on 100 frames), and lifting the
       six-neighbour limit removes it. The fitter agrees with the float64
       model on all 1,056 ions of the row. Every chain and every other
       crystal from two widths up meets the requirement.

.. list-table:: Checks not run or not finished
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Reason
   * - Layout of the whole ``pxt_top``
     - ``make pnr`` was started on the 1.14 M-cell netlist of the earlier
       fitter and stopped in global placement after about 39 minutes, with
       the machine short of memory (placement held 7.5 GB beside other runs).
       The units are routed one by one from the same configuration and
       constraints instead (see :doc:`synthesis`, Layout), which the
       requirements allow past 40,000 cells.
   * - Gate-level simulation of a routed ``pxt_top``
     - No routed ``pxt_top`` exists, so the synthesized netlist of the final
       RTL was run instead, and passed its three tests (see
       :doc:`synthesis`, Gate-level simulation).

.. list-table:: Missed targets and weaknesses
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layout of the fitter
     - Two attempts of ``make pnr-pxt_fitter`` did not close the routing.
       The better one (35% utilization, placement density 0.50) met setup at
       WC by 201.6 ps and hold at BC by 16.3 ps but left 340 router faults,
       all on M4 against the power straps beside the 256-bit-wide macros. The
       first, at 45%, left 289 and stopped at extraction. Both ran on the
       RTL before the fitter's symmetric product rounding and its
       convergence rule at the 32-pixel step limit, and were not rerun. See
       :doc:`synthesis`, Layout.
   * - Crowded 2D crystals
     - Below about 3.5 widths a 9x9 window qualifies 12 to 18 neighbours in
       a 2D crystal, and only the nearest six are subtracted. Such ions keep
       their round-1 fit (0.57 pixel RMS at two widths and width 1.2, where
       the joint least-squares fit gives 0.54). A limit above six would need
       the neighbour models in parallel lanes.
   * - Dense top-level latency row
     - The detector resolves too few ions of a 32-ion chain at three to five
       pixels pitch, so ``top.measure::latency_32_ions_dense`` fits 26 ions
       with one to four neighbours each (13,487 cycles) instead of 32 ions
       with six. By the fitter's cycle formula, 32 ions with six neighbours
       and four rounds take 8,918 fitter cycles, about 4,400 more than that
       row, which puts the record near 17,900 cycles (estimated, not
       measured).
   * - Round-3 neighbours of the saturation scenes
     - In ``fit.unit::test_residual_saturation`` and
       ``test_residual_sum_saturation`` the neighbours restart at amplitude 1
       in round 3, where one unit in the last place of their round-2
       positions moves their round-3 positions by 0.17 to 0.22 pixel in the
       float64 model. The fitter differs from the model there by up to 0.24
       pixel, so these ions are not judged. The tests check that they stay
       that sensitive and would demand the comparison otherwise.
   * - Statistical power of ``fit.rounds``
     - The row fits three frames a scene and allows two standard errors, so
       it catches a large rise of the error over the rounds but not a rise
       of a few percent. ``make fit-study`` measures the rounds on 100
       frames a scene.
   * - Fitter timing before layout
     - ``make synth-pxt_fitter`` meets the layout estimate by 17 ps and
       ``make synth-pxt_top`` by 64 ps. Their ideal-clock slacks are -167 ps
       and -468 ps, from the round counter of the solver through the operand
       select of a shared multiply unit into its 40x14 slice products
       (``pxt_fit_mac``). Synthesized alone, the solver misses by 196 ps
       there and by 142 ps in the sum of the slices. Slicing the operand to
       16 bits, or registering the selected operands a cycle ahead, would
       mend it and was not done.
   * - Stray read beats at the calibration fetch
     - A read beat that arrives while an accepted burst still owes beats
       cannot be told from that burst's data, because every read uses ID 0.
       It is written as burst data and its ``rlast`` ends the burst. Beats
       that no accepted burst owes are dropped.
   * - Kuhn-Munkres proof
     - The partial-permutation proof is bounded: 2 ions to depth 40 and 4
       ions to depth 30, with the argmin replaced by a model. At 64 ions only
       simulation checks it.
   * - Detector tail with a crowded last row
     - The detector ends 11 rows of ``WIDTH / 2`` cycles plus 49 cycles
       after the last pixel (2,865 cycles at 512 pixels wide, measured by
       ``make test-detect.unit``). Candidates on the last row leave one a
       cycle after that, so a last row with more than 11 candidates ends
       more than 64 cycles past the 11 rows, at most 181.
   * - Shape-energy limit
     - The limit of 1/16 that marks a fit window singular was set from one
       ill-conditioned window and not from a sweep.
   * - Ring refusal in the reference model
     - The model refuses ``RING_BASE`` and ``RING_SLOTS`` writes only while
       ``ENABLE`` is 1 or a frame is in ingest, because it decides each
       record when its frame is accepted. The block refuses them as long as
       ``STATUS.RING_BUSY`` is 1, so ``top.ring`` sends its moves of the
       owed-record window without mirroring them to the model.
   * - Result event followers
     - The result checker follows queued events with four sampled
       followers, so an event of the wrong kind within a push of several
       events can pass it. A planted fault of that kind was caught only by
       the result testbench (``result::test_event_hold``).
   * - Testbench limits
     - The result bench decides a record's fullness when its first word is
       handed over, not when the writer tests the ring, so its tests change
       ``RING_TAIL`` only while the writer is idle (``result.same_cycle``
       places the tail write itself). The ingest bench expects every line
       context to be clean, so ``ingest.corners`` checks a failed row 0 on
       its own. The ``ENABLE`` and ``RING_TAIL`` meetings of
       :doc:`interface` are pinned in the unit benches, not through APB at
       the top level.
