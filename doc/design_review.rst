Design review
=============

Each row below is a concrete case that was worked through the design,
with the fault it showed. The table gives each failing case, its
severity, the fix and the test or run that covers it, named by its row in
the tests lists and its testcase. Testcases of rows marked long run under
``make test-long``, outside CI.

The first cases were worked through the design before the RTL was
written. A second set was found later by checking the design against the
requirements, and cases 18 to 21 by comparing the built fitter with a
float64 run of its algorithm. Cases 23 to 29 are weaknesses that the known
issues listed before and faults found in a later reading of the solver and
the proofs. Cases 30 to 35 come from two later changes of the design
(every qualifying neighbour subtracted in parallel lanes, and the state
discriminator). Cases 36 to 40 come from the design of the micromotion
estimator and case 41 from its timing estimate. Cases 42 to 47 come from
the design of rotating mode.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 1
     - Back-to-back 512x64 frames with a detector that reads one pixel per
       clock. It still owes 11 rows of frame N when frame N+1 starts, and
       ingest stalls 15 to 40 percent of the time.
     - high
     - The detector reads at two pixels per clock behind the watermark and
       ingest takes the next frame as soon as a bank is free.
     - ``top.review::back_to_back_no_blanking``, ``top.perf::throughput_512x64``
   * - 2
     - An abort at row 47 while the matcher waits on the watermark for that
       row. The watermark freezes and the early release lets a later frame
       reuse a bank still being read.
     - high
     - An abort also goes straight to the frame store, which marks the bank
       complete and answers pending reads at once as invalid. A bank is freed
       only when both readers have released it.
     - ``top.review::abort_mid_frame_then_two_frames`` (no matcher read waits on the cut row there), ``store::test_abort_with_waiting_matcher`` (the waiting matcher read), frame store checker
   * - 3
     - The result stream is held, the event queue is full and a reorder
       event is dropped, so the sequencer never learns of it.
     - high
     - State-changing events merge into pending registers of their kind.
       Only frame-done events are dropped and counted.
     - ``top.review::result_stream_held_across_events``, ``top.events``, ``result::test_event_hold``, ``top.order::stream_held_across_reorders``
   * - 4
     - A write error on one burst of a record leaves the frame with neither
       a record nor a counted overflow.
     - high
     - A failed record also counts as a record overflow.
     - ``top.review::write_error_on_one_burst``, ``top.ring::write_error_slot_reused``, ``result::test_write_error``
   * - 5
     - A new window origin committed late in frame N after row 0 of frame
       N+1 was prefetched with the old origin.
     - high
     - The shadow set is captured at the frame boundary and the next start of
       frame and its prefetch use exactly that capture.
     - ``top.cal::commit_origin_in_last_row``, ``top.cal::commit_origin_taken_at_abort``, ``top.cal::commit_origin_taken_at_mid_line_start``
   * - 6
     - After a clear the confirmed order is empty, so a later swap is never
       declared, and in 2D every start-up raises a false reorder.
     - high
     - Each site acquires its species after the programmed frames with
       margin and sends an order-acquired event.
     - ``perm.unit::acquire_after_clear``, ``top.order::swap_in_linear_chain`` (from reset, run in ``make test`` as ``top.order_swaps``), ``top.order::mode_change_in_flight``
   * - 7
     - Neighbour subtraction in the fitter reads parameters that are being
       rewritten in the same round, so results depend on solver latency.
     - high
     - Initial-estimate table and two round tables by parity, with a barrier
       per round.
     - ``fit.review::test_chain_timing_independent`` (1, 2 and 32 ions at two-width spacing, with and without backpressure), ``fit.unit::test_close_pairs``, ``fit.rounds::test_rounds_against_truth`` (error against truth round by round)
   * - 8
     - In 2D, a per-track argmax hypothesis turns one misread into a false
       reorder that changes species counts.
     - high
     - 2D hypotheses are single and paired exchanges among at most eight
       tracks whose best species changed.
     - ``perm.unit::exchanges_2d``, ``perm.unit::candidate_limit_2d``, ``top.order::swap_in_2d_crystal`` (run in ``make test`` as ``top.order_swaps``)
   * - 9
     - Masked template sums for saturated or clipped windows on the MAC
       array triple matcher time.
     - high
     - Masked sums run in adder lanes beside the MAC array in the same
       passes.
     - ``match.cycles`` (clean, edge and saturated 64-candidate frames at the same cycles), ``match.unit::test_exact_scores``
   * - 10
     - One Q10.8 format for position, amplitude and background overflows at
       5,000 photons and width 1.2, and at a start position of 514.
     - high
     - Reported positions are clamped Q10.8 with a clipped flag, internal
       formats are wider.
     - ``fit.review::test_bright_narrow_and_edge`` (ions at 510.6 and 511.3 of a 512-pixel window, 5,000 photons at width 1.2), ``fit.unit::test_edges``. No test starts a fit past x = 511, which the window clamp rules out.
   * - 11
     - Bad pixels at x = 100 and 101: one pixel of look-ahead averages pixel
       100 with the uncorrected pixel 101.
     - high
     - Eight-pixel look-ahead and the nearest good pixel on each side.
     - ``top.cal::maps_and_bad_pixels`` (pixels 100 and 101, runs past the look-ahead, both row ends), ``top.cal::maps_random_origins``
   * - 12
     - The box background needs the centre row as well as the entering and
       leaving rows, which the first port budget left out.
     - medium
     - The detector reads three rows per output row, and the port budget
       counts six detector reads per 32 cycles.
     - ``top.perf::throughput_512x64``, ``top.measure::throughput_64_ions_2d`` (with the matcher's reads)
   * - 13
     - The camera switches to 64-line frames while the active height is 128.
       The next start aborts the frame in progress, and if only completed
       frames or idle time were boundaries, the new height would never be
       captured and every later frame would be aborted.
     - high
     - Every abort is a frame boundary. A pending commit is captured before
       the aborting start of frame begins its own frame.
     - ``top.review::height_change_taken_at_abort``, ``ingest.ingest::test_commit_capture``
   * - 14
     - A dark ion beside a lost ion. Empty sites make a swap with the dark
       ion's site win every frame, which is declared as a reorder.
     - high
     - A swap is declared only when every site it changes had a measured
       ion in that frame (:doc:`permutation`, Eligibility).
     - ``perm.unit::dark_beside_lost``, ``perm.unit::coasting_swap_ineligible``, ``top.order::dark_ion_beside_lost_ion``
   * - 15
     - Two close ions within each other's search both settle on the brighter
       peak, so one ion is never fitted.
     - high
     - Each candidate's best offset is chosen only among placements nearer
       to it than to any other candidate (:doc:`matcher`, Search).
     - ``match.unit::test_close_candidates``, ``top.fit::close_pair_within_psf``
   * - 16
     - After a stall, pending events sent ahead of older queued events reach
       the sequencer out of order, and a merged reorder loses which sites
       moved.
     - high
     - Pending registers enter the queue after the older entries and ahead
       of newer events. A merged reorder is followed by the full confirmed
       order (:doc:`permutation`, Order-report series).
     - ``top.review::result_stream_held_across_events``, ``result::test_event_hold``, ``perm.unit::merged_reorder_series``, ``perm.unit::merged_same_cycle``, ``top.order::stream_held_across_reorders``
   * - 17
     - A track lost or started renumbers the later sites, but the confirmed
       order is not moved with them, so an unchanged chain looks reordered.
     - high
     - The track table reports each site removal and insertion, and a new
       site acquires its species alone (:doc:`tracking`,
       :doc:`permutation`).
     - ``perm.unit::remove_and_insert``, ``perm.unit::single_site_insert``
   * - 18
     - A chain at three-width spacing, width 1.2, with 9x9 windows. Ions 4
       pixels away fall outside a neighbour rule measured from the fitted
       ion's centre, while their peaks lie inside its window, so the
       position error is about ten times that of an isolated ion.
     - high
     - A neighbour is counted by its reach into the window box of the fitted
       ion (:doc:`fitter`, Neighbours).
     - ``fit.unit::test_neighbour_rule_edges``, ``fit.rounds::test_rounds_against_truth`` (chains at 2, 2.5 and 3 widths and a 2D crystal, widths 1.2 and 2.0), ``make fit-study``
   * - 19
     - A chain at 1.5 to 2 widths with full-step rounds. The rounds
       oscillate, and four rounds end farther from the truth than one.
     - high
     - From round 2 on, an ion with neighbours takes half its step
       (:doc:`fitter`, Rounds). Since every qualifying neighbour is
       subtracted, no ion is held at its round-1 fit, and the error no
       longer grows with the rounds on any chain or crystal from two widths
       up.
     - ``fit.rounds::test_rounds_against_truth``, ``make fit-study``
   * - 20
     - A dense 32-ion chain in which the new neighbour rule gives every ion
       six neighbours puts the fitter at about 8,900 cycles and the record
       near the 20,000-cycle limit.
     - medium
     - Measured on the densest chain that the detector resolves (5 widths,
       two neighbours an ion): 10,114 cycles with four position and two width rounds (``make
       test-top.measure``). The six-neighbour case is not
       reached at the top level (:doc:`known_issues`).
     - ``top.measure::latency_32_ions_dense``, ``fit.review::test_cycle_formula``
   * - 21
     - The fitter's solver accepted one system per cycle, while a system
       arrives at most every five cycles, and took about half of the
       fitter's 537,678 cells.
     - medium
     - One time-shared LDL-transpose solver on a five-cycle period with a
       two-place queue (:doc:`fitter`, Timing): 255,006 cells for the fitter.
     - ``fit.review::test_cycle_formula``, the queue and idle-solver assertions of the fitter checker, ``make synth-pxt_fitter``
   * - 22
     - Software that moves the host ring after clearing ``ENABLE`` cannot
       tell when the records of frames in flight have been written.
     - medium
     - ``STATUS.RING_BUSY`` and the sequence of :doc:`interface`, Moving the
       ring.
     - ``top.ring::ring_moved_with_frames_in_flight``, ``top.ring::ring_busy_with_start_held``, ``regs::test_ring_busy``
   * - 23
     - A read beat that arrives while no burst is accepted (illegal in AXI)
       is taken as map data while the first burst still waits for
       ``arready``.
     - low
     - The fetch counts accepted bursts and takes a beat only while one owes
       it. Beats no burst owes are dropped. A beat that arrives while a
       burst owes one cannot be told apart, because every read uses ID 0.
     - ``ingest.ingest::test_stray_read_beats``, ``pxt_cal_fetch_prove``
   * - 24
     - Software clears ``ENABLE`` and writes ``RING_BASE`` while a record is
       still owed, and the record lands in the new ring.
     - medium
     - ``RING_BASE`` and ``RING_SLOTS`` writes are refused while
       ``STATUS.RING_BUSY`` is 1 as well as while ``ENABLE`` is 1.
     - ``regs::test_ring_move_while_busy``, ``top.ring::ring_moved_with_frames_in_flight``
   * - 25
     - A template coefficient that was never written reads back as an
       undefined value, unknown in simulation.
     - low
     - A written bit for each of the 72 template rows, cleared by reset. A
       row reads as zero until written, and its first write fills the other
       eight coefficients with zero. Clearing the table after reset (about
       650 cycles of stalled accesses) and a bit per coefficient (648 flops)
       were rejected.
     - ``regs::test_tmpl_unwritten_known``, ``regs.tables::template_unwritten_reads_zero``
   * - 26
     - A neighbour that starts at amplitude 1 in a window symmetric about it
       moves 0.4 pixel from the float64 fit in two rounds, because products
       rounded half up make the sums of opposite rows differ by one step.
     - medium
     - Products round to nearest with ties away from zero (:doc:`fitter`).
     - ``fit.unit::test_residual_sum_saturation``, ``fit.accuracy_ci``
   * - 27
     - With ``FIT_CONVERGE`` at 32 pixels or more, a position step larger
       than 32 pixels is reported as converged, because the step is held to
       32 pixels before the test.
     - low
     - A step held at that limit never counts as converged.
     - ``fit.review_solver::test_converged_large_step``
   * - 28
     - At four ions the bounded Kuhn-Munkres proof (depth 24) never reached
       a full-size job that follows another one.
     - low
     - Depth 30 at four ions, with a cover that shows such a second job is
       reached.
     - ``pxt_assign_km_i4``, ``pxt_review_km_i4``
   * - 29
     - The fitter's proof cuts the solver, so no proof showed that the solver
       queue takes every system and updates each once.
     - low
     - A proof of the solver's queue and schedule with its datapath left
       out, under the row pipeline's one system a period.
     - ``pxt_review_solve``
   * - 30
     - A dense 32-ion chain in which every ion has six neighbours puts the
       fitter near 8,000 cycles and the record near the 20,000-cycle limit.
     - medium
     - Neighbour models run in eight parallel lanes, so an ion row costs
       one cycle for up to eight neighbours (:doc:`fitter`).
     - ``top.measure::latency_32_ions_dense``, ``fit.review::test_cycle_formula``
   * - 31
     - A compact 64-ion 2D crystal in which up to 63 neighbours reach every
       window. Made in the lanes, the nine column factors of each neighbour
       add 54 cycles an ion-round, and the fitter needs 39,168 cycles, more
       than the 32,768 of a 512x64 frame.
     - medium
     - A column-factor unit of eight table lanes runs one ion ahead into a
       store of four sets, so an ion-round costs nine rows of
       ``ceil(n / 8) + 1`` cycles.
     - ``fit.review::test_cycle_formula`` (64 ions, 63 neighbours, four
       rounds), ``fit.neighbours``, ``top.measure::throughput_compact_crystal_2d``
   * - 32
     - The background steps from 5 to 10 photons a pixel with 9x9
       apertures. Every count lands above the old threshold, the bright
       level follows, the dark level never gets a sample and the ion reads
       bright for ever. One saturated pixel in a count lifts the bright
       level out of reach.
     - high
     - The separation of the levels is clamped to a band at both ends by
       moving the other level, and a count with a saturated pixel or a
       clipped aperture moves no level (:doc:`state`).
     - ``make state-study`` (background step), ``state.level``,
       ``top.state_scenes::saturated_pixel_in_aperture``,
       ``top.state_scenes::edge_ion_clipped_aperture``
   * - 33
     - Back-to-back frames in linear mode. The track table finishes frame
       N-1 at a row of frame N that depends on N-1's content, and a short
       line later in frame N decides by timing alone whether levels were
       updated and a report sent for a frame that is then aborted.
     - high
     - Sums are made as rows arrive, but levels are written and the report
       sent only after the end-of-frame marker, and an abort discards the
       sums.
     - ``top.state_track_changes::aborted_frame_under_tracker_delays``
   * - 34
     - A qubit ion stays dark for four frames with a coast limit of three.
       Its track is lost, an ion-lost event goes out, and a new track starts
       from the programmed levels when it lights again.
     - high
     - A coast limit per species, which may be never lost, and a coasting
       track's velocity held at zero (:doc:`tracking`).
     - ``top.state_track::dark_ion_beside_lost_neighbour``
   * - 35
     - The host moves the window origin by four pixels. The tracks stay in
       window coordinates, every aperture misses its ion, all read dark,
       and the predictor takes the jump for velocity.
     - medium
     - A change of the window origin shifts every track by the difference,
       and the discriminator corrects its apertures the same way.
     - ``top.state_track_changes::origin_and_mode_changes``
   * - 36
     - A 6-ion chain. The dark ion at site 1 is lost while the ion at site 3
       moves with an amplitude of 1 pixel and has its alarm up. The track
       table renumbers its sites, and averages kept by entry number in a
       unit on the record stream hand the moving ion's average to the still
       ion now at entry 3 for 13 frames, which then sends a false falling
       event.
     - high
     - The averages, counts and alarms live in the track table beside
       position and velocity and move with their tracks through every
       removal, merge and renumbering (:doc:`tracking`, Micromotion
       averages). There is no separate averaging unit.
     - ``top.motion::lost_and_merged_beside_mover``,
       ``track.motion::test_lost_and_merged``, ``pxt_track_chk``
       (motion events follow the site origins)
   * - 37
     - Width 1.2, amplitude 1 pixel, one width round. The last step is the
       estimate itself, so a convergence gate keeps no moving ion in the
       average and no alarm rises, and with two rounds it drops the largest
       motions. A band sized from a²/2 clips a Gaussian fitted to a smeared
       image, which reads 1.44 px² at an amplitude of 1.5 pixel.
     - high
     - Convergence is information only. Only missing, clipped, singular and
       saturated estimates stay out of the average. The step clip (2 px²)
       and the band (σ²/2 to σ² + 5/2 px²) were chosen by the float64
       study.
     - ``make motion-study``, ``fit.motion::test_estimate_amplitudes``,
       ``fit.motion::test_estimate_clips``,
       ``track.motion::test_refused``
   * - 38
     - A still ion of true width 2.03 whose width is programmed as 2.0
       reads vx + vy of about 0.24 px² against σ², above the 0.125 px²
       limit, so its alarm is up in every frame. The camera's pixel
       integration adds a similar offset.
     - high
     - A baseline per species (``MOTION_BASE``, Q4.12 px²) is subtracted
       from the fitted squared widths, and software calibrates it from
       still ions. A baseline of 0 reports the squared widths.
     - ``top.motion_scenes::baseline_calibrated_from_still_ions``,
       ``fit.motion::test_estimate_baseline``, ``make motion-study``
       (baseline from still ions)
   * - 39
     - Width 2.0, 5,000 photons, background 5, 9x9 window. The Cramér-Rao
       bound on vx + vy is 0.32 px² a frame, so with k = 3 and a 0.125 px²
       limit a still ion has its alarm up in 7 % to 13 % of its frames
       against a 1 % target.
     - high
     - The k = 3, 0.125 px² target holds for widths up to 1.5. Above that
       the target uses k = 4 and 0.25 px². The study still misses at widths
       1.8 and 2.0 and on chains at three widths, which the known issues
       list.
     - ``make motion-study`` at both settings
   * - 40
     - The design first asked for per-ion vx, vy and flags bit exact with a model
       whose fitter is float64 only, so averages, alarms and events could
       not be checked bit for bit near any limit.
     - medium
     - Per-ion values and flags are checked against the float64 width
       rounds within 1/64 px² and a stated margin at the flags' limits.
       Averages, alarms, events and motion words are checked bit for bit
       against the model fed the per-ion values that the motion words
       carry.
     - ``top.motion`` (every testcase), ``top.motion_scenes``,
       ``fit.motion``, ``make accuracy`` (motion part)
   * - 41
     - With four position and two width rounds at 63 neighbours an ion a
       frame takes about 32,500 cycles, 1 % inside the frame time. The bank
       of frame N is released only after the tracker finishes frame N-1,
       whose fit now takes six rounds, which leaves about 2,200 cycles
       before frame N+2 needs the bank in the worst case. The 32-ion record
       grows by about 1,460 cycles and to 100 beats.
     - low
     - A width round costs what a position round costs for the ions it
       takes, and the margins are measured.
     - ``fit.motion_review::test_cycles_budget`` (32,500 cycles),
       ``top.measure`` (bank margin and record latency with two width
       rounds)
   * - 42
     - A 19-ion disc at 7 pixels jumps by 0.3 rad. Kuhn-Munkres, solved
       before the angle is known, gives all 12 outer ions their
       neighbours' sites (147 against 184 px² in all), and the sums then
       give a ``delta`` of -0.16 rad. A lock test on ``|delta|`` and the
       track count alone accepts the frame, or coasts the angle while the
       tracks take the shifted assignment, so 12 tracks are relabelled
       without an event.
     - high
     - The lock rule also tests the residual of the least-squares rotation
       per track, from two more exact sums and the magnitude of the
       vectoring CORDIC. A rejected frame changes no track, starts none and
       moves no coast count, and ``ROT_COAST`` rejected frames in a row
       declare the rotation lost with an event and clear the tracks
       (:doc:`tracking`, Rotating mode).
     - ``top.rotate::jump_lost_and_reacquired`` (three frames rejected
       after a jump of 0.35 rad, each with every track coasting, the loss
       and its event on the third, then a clear and a new lock),
       ``track.rotate::test_jump_lost``,
       ``track.rotate::test_rejected_frame``,
       ``track.rotate::test_reject_runs``,
       ``track.rotate::test_lock_tests_alone`` (the residual test failing
       alone at its boundary), ``make rotate-study`` (200 of 200 jumps
       declared lost, 152 of them rejected on the residual alone in their
       first frame, and no silent relabelling in 1,400 sequences),
       ``pxt_track_rotate_prove``, ``pxt_track_chk`` (a rejected frame
       starts no update, merge or search)
   * - 43
     - A 37-ion hexagonal disc at 2.0 rad a frame with one aborted frame.
       Predicting one step per tracked frame leaves the crystal 2.0 rad
       behind, which is 2π/3 - 0.094 rad, so every ion lies within 2
       pixels of the track 120 degrees round. The fit is good, the
       residual test cannot see it, and the crystal is relabelled by 120
       degrees.
     - high
     - The angle advances by ``k * omega``, with ``k`` the frame-number
       distance from the last tracked frame, in which aborted frames count.
       In rotating mode the state discriminator leaves a frame
       undiscriminated when its job is not from the frame before it
       (:doc:`state`). A gap that ingest cannot see, a frame whose start
       never arrived, is not covered, as :doc:`tracking` states.
     - ``top.rotate::aborted_frame_two_radians`` (six ions at 2.0 rad a
       frame with discrimination on and frame 6 aborted, where frame 7 is
       accepted with ``k`` = 2 and no track discriminated, and frames 5
       and 8 discriminate every track),
       ``track.rotate::test_frame_gaps`` (``k`` of 2 and 3, over an aborted
       frame, 300, ``2^24 + 3`` and over the wrap of the frame number),
       ``state.unit::test_state_rotating``,
       ``state.unit::test_state_job_two_back_rotating``,
       ``state.unit::test_state_job_two_back_2d``, ``make rotate-study``
       (200 of 200 sequences with an aborted frame at 2.0 rad a frame keep
       their identity), ``pxt_state_chk`` (a stale frame reads nothing and
       reports no track discriminated)
   * - 44
     - ``ROT_STEP`` is off by 0.022 rad a frame and the angle takes only
       part of each correction, ``theta = theta_p + alpha * delta``. The
       rest reaches every track update and settles as a sideways velocity,
       so ``omega`` stays 0.0073 rad low for good, and a dark track, whose
       velocity is held at zero, falls 3 pixels behind its neighbours at a
       radius of 21 pixels after 20 dark frames.
     - high
     - ``theta`` takes the whole correction, ``theta = theta_p + delta``,
       so no common turn reaches the track updates. Only ``omega`` has a
       gain (``ROT_GAIN``). No top-level test combines a ``ROT_STEP``
       error with a dark ion. The unit test and the study do.
     - ``track.rotate::test_dark_rate_error`` (the outer ion, dark for 20
       frames under a rate error of 0.007 rad a frame with ``ROT_GAIN`` 0,
       comes back on its own track), ``track.rotate::test_step_off`` (with
       ``ROT_GAIN`` 0x40 the rate error falls below a quarter of its start
       in 20 frames), ``top.rotate::swap_at_half_radian`` (``ROT_RATE``
       moves towards the true step), ``make rotate-study`` (dark ions in a
       third of the main set, and the ``ROT_RATE`` target, which is met on
       589 of 999 sequences, see :doc:`known_issues`)
   * - 45
     - A strobed camera (step 0) with 13 of 16 ions dark for three frames,
       ``ROT_MIN`` 4 and ``ROT_COAST`` 3. Frames with too few tracks count
       as failed, the rotation is declared lost, and the tracks, confirmed
       order, levels and averages are cleared though nothing moved. The
       first frame after a clear holds only new tracks, so a ``ROT_COAST``
       of 1 loops on losses.
     - medium
     - A frame with fewer than ``ROT_MIN`` matched tracks, or fewer than
       half the tracks held, coasts. It neither counts towards a loss nor
       ends a run of rejected frames. Only frames rejected on ``delta`` or
       the residual count, and the acquiring frame after a clear never
       does.
     - ``top.rotate::dark_readout_step_zero`` (six still ions with most of
       them dark for twelve frames at ``ROT_MIN`` 3 and ``ROT_COAST`` 3,
       where frames coast, none is rejected or lost and the tracks are
       cleared in frame 0 only), ``track.rotate::test_too_few_tracks`` (11
       coasted frames and no loss with 2 and 4 of 10 ions lit, and with
       ``ROT_COAST`` 1 a jump right after a clear, or after a clear and a
       dark frame, is lost once and the crystal is acquired and locked
       again),
       ``track.rotate::test_lock_tests_alone`` (``ROT_MIN`` and the half
       rule at their boundaries), ``track.rotate::test_reject_runs`` (a
       coasted frame inside a run), ``pxt_track_rotate_prove``,
       ``pxt_track_rotate_chk``
   * - 46
     - A 7-ion disc at 6 pixels. With ``q`` rounded to 1/256 pixel before
       the sums, the angle has a standard deviation of 7.7e-5 rad against a
       tolerance of a 2^-16 turn (9.6e-5 rad), so about 79 % of frames
       pass against 99.9 %. The products of ``q`` and ``m`` are 20 by 20
       bits, not the 20 by 18 of the turn.
     - medium
     - ``q`` enters the sums in Q.16, 8 fraction bits finer than the track
       format, and the products and sums are sized to stay exact for 64
       tracks at the ends of their ranges. Sine and cosine have 18 fraction
       bits. ``delta`` is compared with a float64 version of the algorithm
       fed the model's own state in every frame, as ``delta`` times the RMS
       radius within 1/256 pixel. The top-level rows compare the angle with
       the model bit for bit and make no float64 comparison.
     - ``track.rot_arith`` (the CORDIC, turn pipeline and sums bit for bit
       against the model in every testcase, with the sums at their widest
       over 64 sites and every vector length from 1 to 56 bits),
       ``track.rotate::test_sums_widest`` (64 and 63 tracks about 2,005
       pixels from the centre), ``dv/model/test_rot_model.py`` (sine,
       cosine and angle within one LSB of the math library, and
       ``test_float64_turns_and_angle_on_random_discs``), ``make
       rotate-study`` (``delta`` within 1/256 pixel on 138,196 of 138,196
       frames, at most 0.000061 pixel, and the turned predictions and ions
       at most 0.00203 pixel from float64)
   * - 47
     - ``theta``, ``omega``, the track count, ``k`` and the status bits do
       not fit one record word beside ``delta``. A 64-ion disc at 8 pixels
       reaches 35 pixels from its centre and leaves a 64-row window.
     - low
     - Every record ends with two rotation words, 0 outside rotating mode,
       so a 64-ion record is 198 words in 13 bursts and the 2 KiB slot
       stays (:doc:`interface`, Record format). The rotation study uses
       512x128 frames with every ion inside.
     - ``result.rotation::test_rotation_words_written`` (records of 1, 5
       and 64 ions, the rotation words at words ``4 + 3N`` and ``5 + 3N``
       and nothing past them), ``result.motion::test_longest_records``,
       ``track.rotate`` and ``top.rotate`` (every record word against the
       model, and the rotation words of linear and 2D records 0 in
       ``top.rotate::mode_changes``),
       ``top.measure::throughput_64_ions_rotating`` (in ``make
       test-long``), the record lengths
       asserted by ``pxt_track_chk``, ``pxt_state_chk``, ``pxt_result_chk``
       and ``pxt_top_chk``, ``make rotate-study``
