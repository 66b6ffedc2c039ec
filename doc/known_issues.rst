Known issues
============

``make test`` and ``make test-long`` count a failure of a test listed in
the first table below as skipped (printed ``XFAIL``) and print ``XPASS``
when such a test passes, so that its row can be removed. The first column
of that table is the test id as the results checker prints it: a row id of
a tests list, or ``ID::testcase`` for one testcase.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 35 65

   * - Test id
     - Reason
   * - ``top.rotate::step_commit_turn``
     - Fails at ``PXT_TB_SEED`` 3 and passes at the default seeds, where
       ``make test`` prints it as ``XPASS``. The testcase checks one point
       of the plan of ``step_and_centre_commits``: frame 6, the first with
       the committed ``ROT_STEP`` of 0.3 rad, must have ``omega`` and its
       turn within 0.01 rad of 0.3 rad. At that seed the model's frame 6
       has ``omega`` 0.2996 rad but turns by 0.2880 rad, because ``theta``
       had drifted 0.011 rad from the true turn by frame 5 and frame 6 took
       that correction. The scene at that seed, not the block, misses the
       plan, and ``step_and_centre_commits`` passes there.

.. list-table:: Checks not run or not finished
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Reason
   * - Equivalence of the routed ``pxt_top``
     - Not proved. ``make equiv-routed-pxt_top`` was tried twice on the
       netlist of ``make pnr``. Without a reset the check ended after 24
       minutes with no answer, having found no pairing of the register
       states. With ``rst_n`` held low for three cycles, the setting it now
       has, it ran out of its 3,600 s budget with no answer. No hints were
       given, since they need the stages of ``make equiv-pxt_top``, which
       was not run. Every unit is proved on a routed netlist of its own
       (see :doc:`synthesis`, Equivalence).
   * - Coverage of the final RTL
     - ``make coverage`` last ran before the result writer's write-order
       mend, the AXI checker's rewrite and the tests ``top.axi_order`` and
       ``top.reset::reset_with_data_ahead_of_address``. Its figures in the
       README and the Verification chapter are those of that run.
   * - Long top-level rows outside CI
     - ``make test`` leaves out the eight rows marked ``long`` so that CI
       ends within its hour, and runs a few of their testcases in rows of
       their own (see :doc:`verification`, Running the tests).
       ``top.clean_random``, ``top.measure_dense`` and ``top.state_measure``
       have no testcase in CI. ``make test-long`` passed all 45 testcases
       of the eight rows on the final RTL in 392 s with four jobs, the
       longest row ``top.measure`` in 300 s.

.. list-table:: Missed targets and weaknesses
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Ideal-clock slack of the matcher
     - ``make synth-pxt_matcher`` on the final RTL gives an ideal-clock
       slack of -114 ps, on the 16 by 9 bit product of a template tap and
       the low byte of a pixel in ``pxt_match_mac`` (release 1.1 gave +68
       ps on the same matcher files, before the frame context grew). The
       layout estimate is +16 ps, and the routed matcher meets setup by
       +590.3 ps at WC (``make pnr-pxt_matcher``). The product has not been
       split further in the RTL.
   * - Dense top-level latency row
     - No 32-ion chain that the detector resolves in full gives every ion six
       neighbours. With the default registers and 2,000 to 5,000 photons, all
       32 ions are resolved only from about 5 widths (6 pixels), where each
       ion has two neighbours, and ``top.measure::latency_32_ions_dense``
       measures that chain at 10,114 cycles with four position and two width rounds (``make
       test-top.measure``). At 4 widths the detector resolves 20 to 26 ions,
       at 3 widths 10 to 12. The fitter's worst case of 63 neighbours an ion
       is measured on the fitter alone (``make test-fit.review``, 21,690
       cycles for 64 ions and four rounds).
   * - Dense crystal at the top level
     - The detector resolves a 64-ion crystal in full only from about 6.5
       pixels at width 2.0 (5.5 at width 1.2), so no top-level scene gives
       an ion more than eight neighbours. In
       ``top.measure::throughput_compact_crystal_2d`` (two widths, width
       1.2) it resolves 3 of the 64 ions (``make test-top.measure``).
       ``top.measure_dense::throughput_dense_crystal_2d`` (8 x 8 square
       crystal at 6.5 pixels, width 2.0, 5,000 photons) fits all 64 ions
       with 6.56 neighbours on average and 8 at most, one lane pass an ion
       (``make test-top.measure_dense``).
       The fitter's worst case of 63 neighbours is measured on the fitter
       alone (``make test-fit.review``).
   * - Rounds on an 8 x 8 crystal at two widths
     - With width 2.0 the RMS error against the truth rises from 0.681 to
       0.847 pixel over four rounds (the script of ``make fit-study`` with
       ``--crystal 8x8``). Every round scheme studied misses there, including
       a hold of ions with more than eight neighbours (0.681 to 0.688). The
       5 x 4 crystals of ``make fit-study`` and the chains meet the
       requirement from two widths up.
   * - Fitter difference from the model on a clamped amplitude
     - In the ``make accuracy`` run of the release before this one, one ion
       of a 64-ion crystal at two widths (width 1.2, 500 photons), whose
       amplitude is clamped to 1 after round 1, differed from the float64
       model by 0.0179 and 0.0195 pixel after rounds 2 and 3 and by 0.0152
       pixel after round 4, the reported result. About 40 % of it comes
       from the interpolated exponential table. The run of this release,
       whose scenes also take width rounds, has every coordinate of its
       6,055 ions within 0.0041 pixel, but the cause is unchanged, and
       ``fit.motion`` meets such an ion at ``PXT_SEED=2`` (below).
   * - Round-3 neighbours of the saturation scenes
     - In ``fit.unit::test_residual_saturation`` and
       ``test_residual_sum_saturation`` the neighbours restart at amplitude 1
       in round 3, where one unit in the last place of their round-2
       positions moves their round-3 positions by 0.17 to 0.22 pixel in the
       float64 model. The fitter differs from the model there by up to 0.24
       pixel (both figures from ``make test-fit.unit``), so these ions are
       not judged. The tests check that they stay
       that sensitive and would demand the comparison otherwise.
   * - Statistical power of ``fit.rounds``
     - The row fits three frames a scene and allows two standard errors, so
       it catches a large rise of the error over the rounds but not a rise
       of a few percent. ``make fit-study`` measures the rounds on 100
       frames a scene.
   * - Fitter timing before layout
     - The fitter misses the target of a positive ideal-clock slack in
       synthesis. On the final RTL, ``make synth-pxt_fitter`` gives -264 ps
       with an ideal clock and meets the layout estimate by 2 ps. The worst
       path now lies in a neighbour lane. The row factor g leaves the delay
       line of the lane's exponential unit (``pxt_fit_exp``), is broadcast
       to the nine column multipliers of the lane with a fan-out of 189 and
       ends in the slice product ``part_q`` of a column multiplier
       (``pxt_fit_mul``). The broadcast and the partial-product select take
       about 1.27 ns of it before the adder chain starts. The solver's
       multiply units still miss by up to 246 ps, from ``part_q`` to
       ``prod_q`` of ``pxt_fit_mac``. The RTL is left as it is, and the
       fitter's timing is judged on the routed design, which meets setup at
       WC by 113.9 ps and hold at BC by 9.4 ps (``make pnr-pxt_fitter``, see
       :doc:`synthesis`, Layout). In ``make synth-pxt_top`` the worst
       ideal-clock path of the whole design is one of these multiply units,
       at -323 ps.

       These attempts were made, each measured with ``make synth-pxt_fitter``
       on the RTL named. Log-depth adders and a separate step shifter took an
       early fitter from -194 to +70 ps, and multipliers and row sums written
       as operators with pipeline registers took a later one from -316 to -228
       ps. Both came before the neighbour lanes and the width rounds.
       Registering the solver's multiply operands a cycle ahead of the product
       took the operand select off the path of -226 ps, and 14-bit slices of
       both operands then gave -252 ps, on the package without the
       rotating-mode fields. With the operands registered and only b sliced,
       the worst path was the slice product, at -313 ps, and slices of a of 20
       and 27 bits gave -262 and -294 ps. Synthesis trades the time freed for
       area until the estimate is just met again, and on the chains of full
       adders that it builds the ideal clock gives each cell about 5% more
       delay than the estimate does. A synthesis run aimed at 92% of the
       clock, a setting of the synthesis script that ``make synth-pxt_fitter``
       does not use, gave +3 ps with an ideal clock and +301 ps by the
       estimate for 0.3% more area.
   * - Reset release in the layout report
     - The report takes the worst recovery and removal slack over every
       asynchronous reset pin, whatever the path starts at. It does not
       check that each such pin is reached from ``rst_n``, so an exception
       that cut the reset off some pins would not show in it. The
       constraints hold no exception but the one into the reset
       synchronizer of ``pxt_top``, which stops the layout unless
       ``rst_n`` reaches the synchronizer's two clear pins and nothing else.
   * - Reset synchronizer in the synthesis constraints
     - ``syn/pxt_top.sdc`` finds the synchronizer's registers by name, before
       they are mapped, and does not check that ``rst_n`` reaches them. Its
       error on a count other than two would not stop synthesis either,
       because synthesis reports a failing constraint as a warning and goes
       on. The layout constraints make the full check and stop the run.
   * - Synchronizer found by name in the layout
     - The layout constraints and the pre-CTS hook find the reset
       synchronizer by its instance name (``u_reset_sync``). A top whose
       synchronizer had another name would be taken for a unit top, with the
       path from ``rst_n`` into the synchronizer timed as data, and no error.
   * - Slew, capacitance and fan-out limits in the layout report
     - The layout target does not read the flow's counts of slew,
       capacitance and fan-out violations. In ``make pnr`` the flow's final
       report lists two outputs of repair buffers above the library's slew
       limit of 320 ps, at 351.03 and 345.05 ps, and no capacitance or fan-out
       violation. ``make pnr-pxt_regs`` and ``make pnr-pxt_ingest`` list none.
       The slew of the other unit layouts was not read.
   * - Clock nets in the count of unrouted nets
     - The layout report counts unrouted signal nets only, and leaves out
       the nets of the clock tree. In the DEF of ``make pnr``, all 16,282
       clock nets have routed wire. The unit layouts were not read for this.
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
       the top level. The float64 check of ``top.motion_scenes`` refits
       each frame with the model's own matcher placements, so a tied
       placement taken by the block at another ``PXT_TB_SEED`` would fail
       it, where the ion comparison tries the tied placements.
   * - Default state discriminator settings
     - The reset band of ``STATE_BAND`` (16 to 1,000 photoelectrons) misses
       the misclassification targets of :doc:`state` even with the reset
       rate k = 2: 4.177 % misread from frame 20 and 22.052 % after the
       background step on the 60 sequences of ``make state-study``
       (the script of ``make state-study`` with ``--reset-values``). The
       targets
       are met with a band of 0.25 to 0.9 times the expected bright-dark
       separation, which depends on the aperture, the photon number and the
       background, so no reset value fits every use (see :doc:`state`,
       Choosing the rate and the band).
   * - Power of the state study in CI
     - The CI subset (``dv/model/test_state_study.py``, 8 sequences) checks
       the study's mechanics but not the misclassification target, because
       subsets of 6 and 12 sequences fall on both sides of the limit. Only
       the 60 sequences of ``make state-study`` judge it. The study runs on
       the reference model, not on the RTL, whose agreement with the model
       is checked bit for bit by the top-level tests.
   * - Lane count position at seed 2
     - Every neighbour-lane row was run at ``PXT_SEED`` 2 to 6 (see
       :doc:`verification`, Top-level tests). At seed 2
       ``fit.motion::test_estimate_lane_counts`` finds one position 0.0161
       pixel from the float64 model (``PXT_SEED=2 make test-fit.motion``), on
       an ion with 25 neighbours whose amplitude fell to 1 in round 1 (the
       case of the clamped amplitude above).
   * - Level window reads that meet a job
     - ``top.state_levels`` reads the level window back to back with six
       tracks across renumberings, a declared reorder of one pair and two
       ``MODE`` changes that clear the tracks, and requires every word that
       such a job changes to be read under the old numbering and then the
       new one. Reads that meet a renumbering of more than six tracks or a
       reorder of more than one pair are checked only in
       ``state.unit::test_state_window``, whose jobs change sites and keys
       at random, and no test reads the window back to back across a
       clear by an ``ION_COUNT`` change. The specification lets a read
       that meets an update return each word from before or after the
       update of its track, so it does not promise that the rows of one
       read pass change numbering at one point. Each word is therefore
       judged on its own. The testcases log every read under the old
       numbering that follows one under the new in the same frame, and
       found none at ``PXT_SEED`` 1 to 3, but they do not fail on one.
   * - Micromotion alarm at width 2.0 and on close chains
     - With two width rounds, 5,000 photons and a background up to 5
       (``make motion-study``), the alarm target (moving ions up in at
       least 99 % of ion-frames from frame 16, still ions in at most 1 %)
       is met on isolated ions and on chains at four widths at widths 1.2
       to 1.8. At width 2.0 isolated ions give 100.0 % and 4.0 %, and
       chains at four widths 98.3 % and 1.04 %, because one frame's
       ``vx + vy`` scatters by 0.44 to 0.50 px² where a 9x9 window reaches
       only two widths. On chains at three widths moving ions are up in
       77.6 % to 100.0 % and still ions in 1.04 % to 39.4 %, because each
       window holds the cores of its neighbours. With one width round the
       chains at four widths also miss at widths 1.2 to 1.5, with still
       ions up in 8.5 % to 19.8 %. These are the figures of the second
       rule tried for the alarm target: the warm-up of the average (see
       :doc:`tracking`, Micromotion averages) replaced a first estimate at
       full weight, which also missed on isolated ions at width 1.8 (still
       ions up in 1.7 %) and gave 98.1 % and 13.4 % on isolated ions at
       width 2.0. No third rule was tried.
   * - Micromotion RMS on chains at four widths
     - The RMS errors of vx and vy against the truth must be within 5 % of
       a float64 version's. With two width rounds the chains at four widths
       and width 1.2 reach 1.087 times the reference, and with one round
       the chains at four widths reach up to 1.43 times it at widths 1.2
       to 1.6 (``make motion-study``). Every other group meets. On chains
       at three widths the reference, a per-window least-squares width fit,
       does not converge in 60 rounds, so the comparison there is weak.
   * - Reset values of the micromotion alarm
     - ``MOTION_RATE`` (k = 3) and ``MOTION_LIMIT`` (0.125 px²) reset to the
       setting of the detection target for widths 1.2 to 1.5. Above 1.5 the
       target uses k = 4 and 0.25 px², which you program. With the reset
       values, ``make motion-study`` measured still ions up in 1.2 % to 43.6 %
       of their frames at widths 1.6 to 2.0 with two width rounds, so no
       geometry meets the target there. At width 2.0 with the reset values, a
       float64 scan that is not in the repository, made before the warm-up of
       the average, showed calibrated still ions crossing the limit, so
       ``top.motion_scenes`` uses 45,000 photons for its still ions of width
       2.03.
   * - Search in the track bench
     - The track unit bench stands in for the permutation search. It
       compares the job and site beats it receives with its model except
       the margins and template scores, and it declares a reorder when the
       test asks for one instead of scoring hypotheses.
   * - Width rounds seen only inside the design
     - No port or register shows the width rounds, so
       ``top.motion::reset_in_width_round_1`` and
       ``top.motion::reset_in_width_round_2`` read the fitter's round
       counter (``u_fitter.width_q``) through the design hierarchy and fail
       when it is not found. Each places its reset at one depth of its round
       per seed, chosen from the length of that round in the frame before.
       The fitter bench places its reset in width round 1 from its own
       cycle count (``fit.motion_review``).
   * - Bank release seen only inside the design
     - No port or register shows when a bank is released, so
       ``top.measure`` reads the frame store's bank status through the
       design hierarchy for its bank margin.
   * - Exchanges of three and four species in the rotation study
     - ``make rotate-study`` declares 192 of 500 planted exchanges within
       three frames, against 97 %: 141 of 141 with two species, 51 of 178
       with three and 0 of 181 with four. The scores at 1,000 photons limit
       the exchanges of three and four species. They are drawn as the
       reorder target draws them, widened to three and four species. The
       windows of three species name their own species in 93.3 % to 98.9 %
       of draws and clear the ``ACQUIRE`` margin of 500 in 18.6 % to 68.5 %,
       those of four species in 70.8 % to 95.0 % and 0.0 % to 51.9 %, so
       few sites are ever confirmed. No exchange-free sequence
       raised a reorder. The search settings were not tuned for more species.
   * - Angle and rate with an off rotation centre
     - Rotating mode fits the angle about the programmed centre. With the
       centre up to 0.5 pixel off, ``theta`` drifts from the truth by 532.8
       mrad RMS at 0.5 rad a frame and 226.0 mrad at 2.0 rad over 100
       frames, the tracks turning the other way in the rotating frame, and
       ``ROT_RATE`` meets its target (0.1 % of the step plus 0.0005 rad) on
       589 of 999 sequences (``make rotate-study``). The free-running
       float64 version drifts alike, so this is the algorithm's. A dark
       track stands still while its neighbours turn, and all 105 identity
       misses and all 5 lost rotations of the study come from dark ions at
       0.5 rad a frame with the centre 0.33 to 0.5 pixel off. The drift
       grows roughly with the square of the centre error. At 0.5 rad a frame
       on 200 sequences, the RMS of ``theta`` is 8.06, 11.38, 29.34 and
       107.66 mrad with the centre off by up to 0, 0.05, 0.1 and 0.2 pixel
       (the script of ``make rotate-study`` with ``--sequences 200 --jumps
       0 --aborts 0 --gain 0x08 --centre-error E``, see :doc:`tracking`,
       Rotation study). A fit about the mean of the matched positions,
       tried outside the repository, removed the drift. It takes four more
       exact sums (``Sq`` and ``Sm``, the sums of ``q`` and ``m`` per axis)
       and forms the centred sums as ``n * Sx - Sq x Sm`` without a divide.
       The block does not have this fit.
   * - Angle of the model against the free-running float64 version
     - At 0 and 0.05 rad a frame the RMS of ``theta`` against the truth is
       7.54 and 8.40 mrad, where the free-running float64 version of the
       algorithm gives 2.83 and 4.78 mrad (``make rotate-study``), against
       a target of 5 %. At 0.5 and 2.0 rad the drift of the off centre
       hides it. With the centre right the model's ``theta`` strays about
       2.2 times as far, 6.27 against 2.85 mrad over 200 sequences and
       every step (the script of ``make rotate-study`` with ``--sequences
       200 --jumps 0 --aborts 0 --gain 0x08 --centre-error 0``). It comes
       from the track format, which holds the velocity to 1/256 pixel a
       frame. A trial outside the repository, which rounded only the
       float64 version's velocity updates to 1/256 pixel a frame as the
       track format does, reproduced the drift, and with four more fraction
       bits it did not. The version fed the model's own state each frame
       meets the target (ratio 1.0000).
   * - Reset value of ``ROT_GAIN``
     - The reset value 0x08 was chosen by the rotation study. With it,
       ``ROT_RATE`` meets its target on 589 of 999 sequences (``make
       rotate-study``), and with 0x20 on 348 of 1,000 (the script of ``make
       rotate-study`` with ``--gain 0x20``). With the centre right 0x08
       meets it on 195 of 200 and 0x20 on 145 (the script of ``make
       rotate-study`` with ``--sequences 200 --jumps 0 --aborts 0 --gain G
       --centre-error 0``). No value meets it on every sequence,
       because the jitter and the position noise of small crystals reach
       ``omega``.
   * - Power of the rotation study in CI
     - The CI subset (``dv/model/test_rotate_study.py``) checks the
       sequences against their plan, the measures on planted cases and four
       short sequences, but no target. Only the 1,400 sequences of ``make
       rotate-study`` judge them. The study runs on the reference model,
       not on the RTL.
   * - Drift of ``theta`` in the dark readout scene
     - ``top.rotate::dark_readout_step_zero`` requires ``theta`` to stay
       within 0.02 rad of 0 on its still crystal. At ``PXT_SEED`` 3 (scene
       seed 6103) ``theta`` reaches 0.0220 rad in frame 15, so the testcase
       fails there, with every record, event and register of the block
       equal to the model. Three accepted frames of three matched tracks
       each correct ``theta`` by 0.005 to 0.007 rad in the same sense,
       ``omega`` grows to 0.0006 rad a frame, and the coasting frames carry
       it on until every ion is lit again in frame 16. It passes at the
       default seed and at the other seeds run (see :doc:`verification`,
       Top-level tests). On the model alone (``run_on_model`` of the
       rotating-mode test helpers) ``theta`` exceeds 0.02 rad at 2 of the 60
       scene seeds 100 to 159, reaching 0.0399 rad at most.
   * - Residuals after the centre move of the commit scene
     - ``top.rotate::step_and_centre_commits`` requires every residual
       ``R`` from frame 10, where the centre moves with the crystal, to
       stay below 0x40 (0.25 px²). It fails at ``PXT_SEED`` 4 (scene seed
       7105) with 0x53 and at ``PXT_SEED`` 5 (scene seed 8105) with 0x8e,
       both in frame 10, with every record, event and register of the
       block equal to the model. At ``PXT_SEED`` 5 frame 8, before the
       move, already reaches 0x47. It passes at the default seed and at the
       other seeds run (see :doc:`verification`, Top-level tests). On the
       model alone the scene reaches 0x40 or more at 18 of the 60 scene
       seeds 100 to 159 in frames 1 to 9 and at 11 of them in frames 10 to
       13, so the limit lies within the scatter of the residual of seven
       ions rather than marking the centre move.
   * - Rotating mode at the top level
     - The top-level rotating tests compare every record and event with
       the bit-exact model, but none sets a ``ROT_STEP`` error while an ion
       is dark, and none compares the angle with the float64 version of the
       algorithm. The track unit bench
       (``track.rotate::test_dark_rate_error``) checks the first on the
       RTL, and the rotation study on the model only. The study and
       ``dv/model/test_rot_model.py`` check the second, on the model only.
