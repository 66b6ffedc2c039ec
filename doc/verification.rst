Verification
============

The block is verified against one transaction-level reference model. The
model and the tests are written from this specification, not from the RTL.
The model
(``dv/model/pxt_model.py``) is bit-exact for conversion, detection, tracking,
the assignment, state discrimination, records, events, counters and the
register file. Its own checks (``dv/model/test_model.py`` and the other
``test_*.py`` files beside it) compare it with independent implementations:
SciPy filters for the detector, a brute-force search of order-preserving
matchings for the assignment, direct formulas for the conversion and the
PSF integral, pixel loops and brute-force level sweeps for the state
discriminator, and a float64 version of the rotating-frame steps
(``dv/model/rot_float.py``). The synthetic frames
(``dv/model/frames.py``) are made with NumPy at fixed named seeds: Gaussian
PSF width 1.2 to 2.0 pixels, 500 to 5,000 photons per ion and Poisson
background of 2 to 20 photons per pixel. The PSF is integrated over each
pixel, and a moving ion is the average of 32 phases of a sinusoidal motion
along its direction (see :doc:`fitter`, Micromotion study).

Every test runs with the bound checker modules of ``dv/checkers`` compiled
in. They carry the handshake rules of every valid/ready interface, the AXI4
write, AXI4-Stream and APB protocol rules, FIFO overflow and underflow, and
these frame invariants:

* one record or one counted overflow per accepted frame, in frame order
* no bank written while any of its three readers holds it
* a watermark that never goes back
* a partial, order-preserving matching in every assignment
* at most two frames in the state discriminator
* a state report only for the last complete frame
* record words that the discriminator changes only in their state bits

The AXI4 write checker (``pxt_axi_chk``) follows the write dependencies of
AXI4, not an order of its own. Write data may come before, with or after
its address, and the checker pairs data bursts with addresses in the order
of each. It requires ``wlast`` exactly on the last beat of each burst, at
most 16 beats of data ahead of an address, and a response only in a cycle
after both the address and the last beat of its burst. Bound to the result
writer, it also holds the writer to its own order: data only of a burst
whose address is valid or accepted (``a_w_address_valid``). It holds up to
63 unpaired bursts.

For rotating mode they
carry the lock rule (``pxt_track_rotate_chk``): a loss exactly on the
``ROT_COAST``-th rejected frame in a row, at most one outcome a frame, one
lost event for every loss and a locked event on the first accepted frame
after a clear. They also carry the run, latency and hold rules of the
CORDIC, the turn pipeline and the sums (``pxt_track_rot_chk``), and the
rotation words, events and held match beats of the track table
(``pxt_track_chk``). A failed assertion fails the run.

Running the tests
-----------------

``make test`` runs every row of ``dv/units/tests.list`` and
``dv/top/tests.list`` but the long rows (below) in parallel, each in its own folder under
``build/tests``, and the model checks under pytest. It then reads every
``results.xml`` and prints one line per testcase and a closing
``N passed, N failed, N skipped`` line. A missing or unreadable results file,
a simulator error, a time-out or a test module that no row runs is a
failure. ``make test-ID`` runs one row.

Rows marked ``long`` in ``dv/top/tests.list`` are left out of ``make test``,
so that CI ends within its hour, and ``make test-long`` runs them. They are
``top.random``, ``top.clean_random``, ``top.order``, ``top.measure``,
``top.measure_dense``, ``top.trace``, ``top.state_measure`` and
``top.state_levels``. ``make test`` runs a few of their testcases in rows of
their own, through a ``tests=`` filter on the same module:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Row in ``make test``
     - Testcases
   * - ``top.random_one``
     - ``random_seed_1`` of ``top.random``
   * - ``top.order_swaps``
     - ``swap_in_linear_chain`` and ``swap_in_2d_crystal`` of ``top.order``
   * - ``top.measure_latency``
     - ``latency_32_ions_linear`` of ``top.measure``
   * - ``top.trace_short``
     - the eight testcases of ``top.trace`` that run under two minutes each
   * - ``top.state_levels_band``
     - ``upper_band_end`` of ``top.state_levels``

``top.clean_random``, ``top.measure_dense`` and ``top.state_measure`` have no
testcase in ``make test``. ``top.clean_random`` repeats ``top.clean`` from
random flop values, and ``top.gate_random`` starts the whole top from random
flop values in ``make test`` as well.
The other two measure throughput and latency figures, which are quoted
with ``make test-top.measure_dense`` and ``make test-top.state_measure``.

``PXT_SEED`` changes the simulator
seed, which is 1 by default, and every test draws its stimulus from fixed
named seeds of its own. The state rows (``state.*`` and ``top.state_*``),
``fit.neighbours``, ``fit.review``, ``fit.motion``, ``fit.motion_review``,
``top.measure_dense``, ``track.rot_arith``, ``top.rotate`` and
``top.rotate_events`` move those seeds with ``PXT_SEED`` and keep their
stimulus at seed 1. A failing test that is listed in
:doc:`known_issues` is counted as skipped and printed as ``XFAIL``.

Unit tests
----------

Each unit folder of ``dv/units`` has a README with the bench, the model it
compares with and every testcase. The rows are these:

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
       idle, enable, reset in mid-frame, frames calibrated from maps and a
       bad-pixel list while the memory sends read beats that no burst owes
   * - ``ingest.same_cycle``
     - ``ENABLE`` set and cleared in the cycle of a start pixel and in the
       cycle before it
   * - ``ingest.corners``
     - Full-width windows at every origin phase, whose rows need a map word
       past the row buffer, a failed row 0 in a frame started by the pixel
       that aborts the frame before it (also with ``tlast``), a frame with a
       bad-pixel list cut by a start pixel that starts a frame without maps
       at once, a listed first pixel after a row cut by an abort, and failed
       list words across a 128-byte boundary
   * - ``store``
     - Random aligned and unaligned reads of the detector, matcher and state
       discriminator ports against a model, reads against full-rate writes
       and the three readers against each other, watermark waits, an abort
       while a matcher read waits followed by two frames, bank alternation
       with a bank freed only after all three readers release it, reset in
       mid-frame
   * - ``detect.unit``
     - Candidate lists bit-exact with a model on Poisson frames, edge and
       saturated ions, close pairs, plateaus, box widths 3 and 15, the
       128-candidate overflow, aborts, small windows and the 512x64 cycle
       count
   * - ``detect.edges``
     - Local maxima on the last column below zero, found with a negative
       threshold
   * - ``detect.limits``
     - Pixel minus background above +32767 and below -32768 at every box
       width
   * - ``track.table``
     - Predictor update, coasting and loss, gates, new tracks, clears on mode
       and ion-count changes, ion overflow, aborted frames, random record
       streams with backpressure, site beats to the search taken one cycle in
       five, the 32 by 32 latency, a coast limit per species, the velocity
       held at zero on coast, the window origin shift (not on a clear or an
       abort), the jobs and site beats to the state discriminator, taken
       with rare ready and compared with the model's job, and the search
       job and site beats compared with the model
   * - ``track.mutants``
     - One track driven past both ends of the position range in x and y
       through the window origin shift
   * - ``track.review``
     - A coast limit of 255, which never loses a track
   * - ``track.motion``
     - Micromotion averages, alarm rise and fall, motion events and the
       record's motion section against the bench model: losses and merges
       beside a moving ion, species changes, reorders declared by the
       search's stand-in in linear and 2D mode with averages, counts and
       alarms checked by hand, the warm-up of the average with values worked
       out by hand, k = 0, 3, 5 and 7 on tracks whose first estimates lie far
       from the rest, so that the warm-up decides their alarms, the count
       held at 255 with averages worked from the specification in the test,
       the estimator switched off and on, coasting, refused estimates, mode
       and ion-count clears, and a random run in both modes
   * - ``track.rotate``
     - Rotating mode against the bench model: crystals turning 0, 0.05, 0.5
       and 2.0 rad a frame, ``ROT_STEP`` off the true step, changed with
       and without the crystal, over an aborted and on a rejected frame, a
       dark ion coasting 20 frames under a rate error, too few tracks
       (``ROT_MIN`` and the half rule) with ``ROT_COAST`` 1 after a clear,
       a rejected frame, a lasting jump that is lost, runs of rejected
       frames broken by accepted and coasted ones, each test of the lock
       rule failing alone at its boundary, frame-number gaps up to
       ``2^24 + 3`` and over the wrap, 64 tracks about 2,005 pixels from
       the centre, ``theta`` wrapping both ways, and backpressure on every
       output
   * - ``track.rot_arith``
     - The CORDIC, the turn pipeline and the sums with the residual test
       alone, bit for bit against the arithmetic of the Track table
       chapter: every vector length from 1 to 56 bits, the quarter turns,
       2,000 turns one a cycle and with gaps, the sums at their widest
       over 64 sites, the residual clamp and its test at equality, and a
       clear with terms in flight
   * - ``assign.dp``
     - The dynamic program against a reference recurrence and a brute-force
       search, corner sizes 0 to 64, forbidden entries, and the cycle bound
   * - ``result``
     - Record addresses, ring wrap, ring full, write errors with slot reuse,
       AXI backpressure, a memory that holds ``awready`` until it sees
       ``wvalid``, a held result stream with merges and drops, reset in
       mid-burst
   * - ``result.review``
     - Record outcome in the cycle after the last response, errors on the
       first and last of nine bursts, late responses and a two-slot ring
   * - ``result.same_cycle``
     - A ``RING_TAIL`` change in the cycle of a fullness test and in the
       cycle before it, events of every source in one cycle, and an order
       report in the cycle after an event
   * - ``result.state``
     - State report series of one to seven events taken whole, a series
       dropped whole and counted behind queued events and behind the events
       of its own cycle, a drop while a pending register is occupied, the
       place of a series among the events and order reports of its cycle,
       and a random mix with every source under backpressure
   * - ``result.motion``
     - Records of 64 ions (198 words, 13 bursts) under backpressure, with a
       write error on a last burst and a full ring, motion events through a
       full queue and a held stream with merged counts up to 15, and their
       order among the other kinds in one cycle and in the pending registers
   * - ``result.rotation``
     - Rotation events beside ion-lost, motion and error events on a held,
       slow and free stream, merged in a pending register of their own with
       a count saturating at 15, their place among the events of one
       cycle, all six pending registers occupied at once, and the two
       rotation words of records of 1, 5 and 64 ions at words ``4 + 3N``
       and ``5 + 3N`` of their slots
   * - ``regs``
     - Reset values, every register including the ``STATE_*`` registers and
       the per-species limits of ``TRACK_COAST``, refusals (an aperture
       other than 1, 3, 5, 7 or 9, a band with ``LO`` above ``HI``),
       interrupt, counters including ``CNT_STATE_DROPPED``, commit capture
       including the same-cycle cases, APB in and after reset, the
       ``MOTION_*`` registers with their refused values, the level
       window with wait states, a refused write and a read in the first
       cycle after reset, and the ``ROT_*`` registers: ``MODE`` 2 through a
       commit, the centre and step in the shadow set, ``ROT_ANGLE`` and
       ``ROT_RATE`` read from values that the bench drives in place of the
       track table, ``MODE`` 3, ``ROT_MIN`` and ``ROT_COAST`` refused, and
       the three rotation counters
   * - ``regs.same_cycle``
     - ``ENABLE`` and ``RING_TAIL`` at their outputs in the cycle after the
       access phase, and register, template and level window accesses
       under way through reset
   * - ``regs.tables``
     - Calibration registers (reset, read-back, refused values and strobes),
       template reads and writes through a matcher stand-in with held ready
       and late answers, unmapped cells, the set that a commit makes
       inactive, refusal while a frame in flight uses the set, reset with
       frames in flight
   * - ``assign.km``
     - 2D answers against SciPy's ``linear_sum_assignment`` and a model of
       the chapter's procedure, shapes 0 to 64 with S and N unequal,
       forbidden entries and rows, ties, extreme skip costs, linear jobs
       between 2D jobs, reset in mid-solve, and the cycle bound
   * - ``match.unit``
     - The matcher against the float64 model over every template size and
       species count, clipped edges, saturated pixels, an abort, the 64-ion
       cap, fit-stream backpressure, the template port, the close-candidate
       case and reset
   * - ``match.cycles``
     - Cycles per candidate for every size and species count, and per
       64-candidate frame with clean, edge and saturated windows
   * - ``match.fifos``
     - Results of four windows waiting while the fit stream holds a SOF
       beat, none lost
   * - ``match.limits``
     - Amplitudes past both ends of the 16-bit field
   * - ``fit.unit``
     - The fitter against the float64 model on random frames, close pairs,
       edge ions, saturated pixels, an ion with eight neighbours that are all
       subtracted, 1 to 4 rounds, singular systems, aborted frames,
       back-to-back frames, reset in mid-frame, the 64-ion limit, a long
       output hold, the convergence threshold, negative amplitude fields,
       residual saturation and the edges of the neighbour rule
   * - ``fit.random_start``
     - ``fit.unit`` with every flop starting from a random value
   * - ``fit.review``
     - Chains of 1, 2 and 32 ions at two-width spacing with and without
       backpressure, a bright narrow ion and edge ions, and the frame cycles
       of the lane schedule, exactly, with up to 63 neighbours an ion
   * - ``fit.neighbours``
     - Neighbour counts at the edges of the eight model lanes and drawn from
       0 to 63, each frame kept only when leaving out one of the neighbours
       at a lane edge moves the probe's fit, 64-ion triangular crystals,
       neighbours at the reach of the window box and one pixel past it, a
       probe on the corners of the frame window, and saturated pixels in a
       neighbour's light
   * - ``fit.review_solver``
     - Steps of hundreds of pixels, which must not be marked converged at
       thresholds up to 256 pixels
   * - ``fit.rounds``
     - Chains and 2D crystals fitted with 1 to 4 rounds against the model,
       and the RMS error against the truth round by round
   * - ``fit.accuracy_ci``
     - The position-accuracy target on a subset of about 900 ions, and the
       motion target on its estimates
   * - ``fit.motion``
     - Width rounds against the float64 model: isolated moving ions (0 to
       1.5 pixel along x, y and the diagonal, widths 1.2 and 2.0, one and
       two width rounds), neighbour counts around the lane passes up to 63,
       the step clip and both ends of the band, width-singular windows,
       flagged pixels and windows cut by the frame window, enabled and
       disabled species in one frame, baselines and the top of Q5.9, and
       positions, flags and scores bit-identical to the same frames
       without width rounds, and frames whose last estimated ion is read by
       the output in the cycle of its width-table write
   * - ``fit.rsqrt``
     - The reciprocal square root of the width rounds alone, compared bit
       for bit with a reference written from the fitter chapter: every code
       below 4096, powers of two, both ends of every seed step, the lift
       bounds, the top of the range, random streams with gaps, the tag and
       reset
   * - ``fit.rsqrt_tag``
     - The random and reset testcases of ``fit.rsqrt`` with a 7-bit tag
   * - ``fit.mac``
     - One multiply unit of the solver alone, against the unit of the
       fitter chapter: 9,000 products of full-range operands, near the
       slice edges and at the extremes, issued back to back and with gaps
   * - ``fit.motion_review``
     - ``MOTION_CTRL`` changed while the frame before is fitted (``ROUNDS``
       of 3 used as 2), an aborted frame with and without backpressure,
       reset in a width round, and the frame cycles of the schedule with
       enabled and disabled species and for 64 ions with 63 neighbours,
       four position and two width rounds
   * - ``perm.unit``
     - Every frame's answer, events and order reports against a brute-force
       search of up to 8 sites, linear and 2D, acquisition, site edits,
       eligibility of swaps with dark or coasting sites, margin and streak,
       merged reorders and order-report series, reset in mid-frame
   * - ``perm.reorder``
     - The reorder-detection target on 400 score sequences
   * - ``perm.limits``
     - Eighteen reorders held behind an owed series, which leave as one
       event with a merged count of 15
   * - ``state.level``
     - The level pipeline alone against a model of its own: hand-worked
       cases, both ends of the band, rates 0 and 15 and the hold flag, levels
       and counts at the 20-bit limits, weights 0 to 255 around the
       threshold, a bright level below the dark one, 20,000 random cases and
       reset with cases in flight
   * - ``state.unit``
     - The whole discriminator against a direct reading of its chapter, with
       a frame store and a track table in the bench: random tracks,
       apertures, parameters, window moves and aborts over 40 frames, every
       species enabled with up to 64 tracks, every word of the level window
       read after each frame and at random while frames run, records of
       ``6 + 3N`` words whose motion and rotation words, of any bit
       pattern, must leave unchanged in place, and rotating frames whose job
       is not from the frame before, which must read nothing and report no
       track discriminated, beside the same frames in 2D mode, which must
       be discriminated
   * - ``state.cov``
     - Aperture sums at and past the 20-bit count and record field limits,
       with saturated pixels, and jobs of 59 to 64 sites that send report
       series of six and seven events, against the reference model, with
       the same record and motion word checks as ``state.unit``

Top-level tests
---------------

Top-level tests drive ``pxt_top`` with a camera model that honours
``tready`` and inserts random gaps, an AXI memory with random ready, random
response latency and error injection that takes write data before, with or
after its address and can hold a write address until it has seen the data
of its burst, an APB driver that takes every address
from ``include/pxt_regs.h`` and a result-stream sink with random and long
backpressure. Records are read from the memory as ``RING_HEAD`` advances and
compared word for word with the model, state bits included, and every
state report series must equal the model's and leave whole, ahead of its
frame-done event. Windows are 64x16 to 128x32 with 2 to 8 ions, except in
the measurement rows, ``top.trace`` and ``top.axi_order``. The module README in ``dv/top``
lists every testcase. Rows marked long run under ``make test-long`` only,
and ``make test`` runs some of their testcases in rows of their own (see
`Running the tests`_).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Row
     - Covers
   * - ``top.clean``
     - Linear chains of 4 and 8 ions over 32 frames, a 64-site record,
       saturated ions, frames with candidate and ion overflow
   * - ``top.clean_random``
     - ``top.clean`` with every flop starting from a random value
       (long, run by ``make test-long`` outside CI)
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
   * - ``top.axi_order``
     - A subordinate that takes each write address only after it has seen
       ``wvalid`` of the burst, on every burst of one record and on about
       half the bursts of eight records, and one that raises ``wready`` only
       behind an accepted address
   * - ``top.tracking``
     - A dark ion that coasts while its neighbour stays, and one that is lost
       past the coast limit of its species
   * - ``top.perf``
     - Record latency on 128x32 frames, and back-to-back 512x64 frames with
       ``tready`` high throughout
   * - ``top.regs``
     - Register access at the top level, the ``STATE_*`` registers, the
       ``MOTION_*`` reset values, and ``VERSION`` read as release 1.3
   * - ``top.random``
     - Constrained-random regression over many frames with malformed frames,
       commits, and random backpressure on every port
       (long, run by ``make test-long`` outside CI)
   * - ``top.review``
     - One directed test per design-review case that the built units can show
       (see :doc:`design_review`)
   * - ``top.review_units_a``
     - A frame with more than 128 candidates that is then aborted, which must
       not count as a candidate overflow
   * - ``top.fit``
     - Fitted positions in records against the float64 model, one round,
       mixed species, an edge ion with a clipped template, saturated pixels,
       two ions within one PSF width
   * - ``top.species``
     - Template writes during traffic, species count and template sizes
       changed by a commit while a frame is in flight
   * - ``top.templates``
     - Template read-back over APB, and writes accepted or refused while a
       frame in flight uses the set
   * - ``top.order``
     - Planted swaps in a linear chain and in a 2D crystal, a zigzag
       transition of a close pair, the same swap and transition made slow
       with skip costs that let the sites follow the closing pair, a dark ion
       beside a lost one, a mode change in flight, and the result stream held
       across several reorders with the order rebuilt from the events alone
       (long, run by ``make test-long`` outside CI)
   * - ``top.2d``
     - A 2D crystal of 8 ions with total costs checked against SciPy
   * - ``top.cal``
     - Offset and gain maps and bad-pixel lists against the model at random
       origins, read errors under traffic and with aborts, a slow memory and
       held read ready, a malformed frame with maps on, origin commits taken
       at an abort and in the last row, reset with reads outstanding, map
       enable and base changes
   * - ``top.measure``
     - The 32-ion record latency on 512x64 frames in linear mode, for a
       chain on the last rows, a dense chain at five widths and two
       staggered rows, and the 64-ion throughput on back-to-back 512x64
       frames in 2D mode, for a 4x16 crystal and a compact crystal at two
       widths, all with four position and two width rounds and every
       species estimated, the same throughput for a 64-ion disc at 6.5
       pixels in rotating mode turning 0.3 rad a frame, whose every frame
       after the first must run the whole angle estimate in the model, and
       the margin by which a frame's bank is free before the frame after
       next needs it, read from the frame store's bank status inside the
       design (long, run by ``make test-long`` outside CI)
   * - ``top.measure_dense``
     - The 64-ion throughput on back-to-back 512x64 frames in 2D mode for
       the densest 8 x 8 crystal that the detector resolves in full (6.5
       pixels, width 2.0), with every ion fitted and its neighbour count
       checked (long, run by ``make test-long`` outside CI)
   * - ``top.motion``
     - Motion averages, alarms, events and motion words against the model
       bit for bit, and every ion's estimate against the float64 width
       rounds within 1/64 px²: alarm rise and fall, a neighbour lost and
       merged in beside a moving ion, a reorder, a mode change, aborted
       frames, a full queue and backpressure, register changes between
       frames and on a coasting track, a saturated mover, a saturated ion
       whose last width round is singular after a clip, reset inside
       the first width round of a frame and, in a second testcase, inside
       the second, as the fitter's round counter shows it, each with an
       APB read in the first cycle after it, the warm-up of the average on
       an ion that moves in its first frame only, and random segments in
       both modes, whose first segment must hold an ion whose averages
       differ between the warm-up and the first estimate at full weight
   * - ``top.motion_scenes``
     - Still ions of width 2.03 programmed as 2.0, read with a baseline of
       0, of the programmed width and calibrated from the still ions as
       software would, and a moving ion among still ones that raises its
       alarm alone after 2^k estimates
   * - ``top.trace``
     - The smallest window (16x8, one ion, every 9x9 template clipped) and
       the largest (512x128, ions on the last rows), a chain of about 64
       ions in linear mode, every shadow field changed by one commit in
       flight (2D to linear, 4 to 64 ions, 2 to 4 species of 5x5 to 9x9, 4
       rounds to 1, a new window), maps on a 512-pixel window at ``X0`` = 3
       (129 map words a row) and on a window past sensor row and column
       65535 with the largest stride, a ``RING_TAIL`` write while a record
       is being written, a gate closed on one site, every malformed kind
       while the block holds ``tready`` low, and a reset with events queued
       on a held stream, with a commit pending and in a template write,
       each followed by an access in the first cycle
       (long, run by ``make test-long`` outside CI)
   * - ``top.gate_random``
     - The short runs of the gate-level test (control outputs known after
       reset, a linear, a 2D and a rotating run of 64x16 frames) on the RTL
       with every flop starting from a random value
   * - ``top.state_scenes``
     - State discrimination of ions on the window edges with clipped 9x9
       apertures, of an ion that saturates the camera whenever it is bright
       (flagged, levels held), and of two species with only one enabled
   * - ``top.state_events``
     - State report series that meet a full queue while the stream is held,
       dropped whole and counted in ``CNT_STATE_DROPPED``, and back-to-back
       frames of 8 ions under random and long holds
   * - ``top.state_reset``
     - Reset in mid-frame while aperture rows are read, then a
       ``STATE_APERTURE`` read and a pixel in the first cycle, and the reset
       values and refused writes of the state registers
   * - ``top.state_measure``
     - With discrimination on: the state report of 32 ions within 1,000
       cycles of the last pixel on back-to-back 512x64 frames, the 64-ion
       throughput in 2D mode, and the 32-ion record latency
       (long, run by ``make test-long`` outside CI)
   * - ``top.state_track``
     - A species-1 ion dark for twelve frames beside a neighbour that is
       lost, a track made, dark and lost, and a reorder that restarts both
       sites from the programmed levels
   * - ``top.state_track_changes``
     - The window origin moved twice, then ``MODE`` and ``ION_COUNT``
       changed between frames, and frames aborted on their last line after
       their aperture rows, with the frame before tracked early or late
   * - ``top.state_levels``
     - Every word of the level window against the model after every frame:
       ions held on the upper band end at rate 5, a background step that
       drags the dark level along, and a band whose lower end lies above the
       separation; and the window read back to back while frames run, each
       read checked against the table before the frame's update, the one
       after it, and the one between classification and the job (new levels
       under the old numbering). This is done over 24 frames with the tracks
       on their sites, over 28 frames in which two ions are lost and two
       new tracks are sorted in on other sites, over 24 frames with a
       declared reorder of two ions of different species, and over 24
       frames with two ``MODE`` changes that clear the tracks. Every word
       that a renumbering, the reorder or a clear changes must be read
       under both numberings (long, run by ``make test-long`` outside CI)
   * - ``top.state_series``
     - A chain of 24 ions whose reports are series of three events, under a
       held stream: series dropped on a partly full queue and on a full one,
       one behind an ion-lost event in its pending register, against the
       model's queue on the same schedule with ``CNT_STATE_DROPPED`` and
       ``CNT_EVENTS_DROPPED``, and the level window after every frame
   * - ``top.rotate``
     - Rotating mode against the model: acquisition, lock and a planted
       exchange of two species at 0.5 rad a frame with ``ROT_STEP`` off, an
       aborted frame at 2.0 rad a frame with discrimination on (``k`` = 2
       and the next frame undiscriminated), a dark readout of most ions at
       step 0 that coasts and loses nothing, a jump of 0.35 rad that is
       rejected three times, lost and locked again, ``ROT_STEP`` and the
       centre committed between frames with ``ROT_ANGLE`` read back to back,
       window moves with discrimination on, and mode changes between
       linear, rotating and 2D frames
   * - ``top.rotate_events``
     - Rotation events merged on a held stream while the rotation is lost
       and locked again five times with ``ROT_COAST`` 1, two losses under
       random and long holds with discrimination on, and a reset during the
       vectoring run of an angle estimate followed by a ``ROT_ANGLE`` read
       and a pixel in the first cycle

``top.state_track`` and ``top.state_track_changes`` also replay the model
without the reorder restart or with the aborted frames' level updates, and
require the state bits to differ, so that a block that missed either would
fail the test.

Two level faults passed the top-level state tests while the levels could be
seen only through the state bits. ``dv/units/state/level_faults.py``
applies each to a copy of the tree under ``build/faults/`` and runs a row
there (``python3 dv/units/state/level_faults.py run FAULT ROW``). Both are
caught by ``top.state_levels::upper_band_end``, which ``make test`` runs as
``top.state_levels_band``. They show only through the level window, while
the records and events of the faulty copies still equal the model's.

.. list-table:: Planted level faults against ``top.state_levels``
   :header-rows: 1
   :widths: 22 48 30

   * - Fault
     - Change in ``pxt_state_level.sv``
     - Result
   * - ``clamp_late``
     - The upper band end clamps only once the separation passes ``HI``
       by one photoelectron (16 counts)
     - Caught by ``upper_band_end``, whose window reads differ from the
       model from frame 4 on. ``lower_band_end`` passes.
   * - ``upper_moves_class``
     - At the upper band end the level of the class is pulled back to
       ``HI`` from the other level, in place of the other level
     - Caught by ``upper_band_end``, whose window reads differ from the
       model from frame 1 on. ``lower_band_end`` passes.

Four record faults are planted the same way by
``dv/units/state/record_faults.py``: a wrapper around a renamed copy of
``pxt_state`` drops, swaps or changes motion words at the record output.
Each fails every testcase of ``state.unit`` and ``state.cov`` at
``PXT_SEED`` 1 (``python3 dv/units/state/record_faults.py run FAULT ROW``),
and the wrapper without a fault passes both.

Every state row was run once at each ``PXT_SEED`` from 1 to 6 on the final
RTL of the level window (``PXT_SEED=N make test-ID``). Each run is one row
with all its testcases. Two testcases failed then, each at one seed and each
on its own check that the drawn scene reaches the test's point, with the
block still equal to the model. Both scenes were changed afterwards, and
``top.state_measure`` and ``top.state_track_changes`` were run again at every
seed on the RTL with the fitter's width rounds, before the warm-up of the
micromotion average changed the track table. Their rows give these later
runs. At the default seed ``top.state_track_changes`` runs in ``make test``
and ``top.state_measure`` in ``make test-long``.

.. list-table:: State rows at seeds 1 to 6
   :header-rows: 1
   :widths: 30 14 56

   * - Row
     - Testcases
     - Result
   * - ``state.level``
     - 8
     - Passed at every seed
   * - ``state.unit``
     - 3
     - Passed at every seed
   * - ``state.cov``
     - 2
     - Passed at every seed
   * - ``top.state_scenes``
     - 3
     - Passed at every seed
   * - ``top.state_events``
     - 2
     - Passed at every seed
   * - ``top.state_reset``
     - 1
     - Passed at every seed
   * - ``top.state_measure``
     - 3
     - Passed at every seed, with a worst state report latency of 413
       cycles. ``report_latency_32_ions_linear`` keeps the first lattice
       on which a copy of the model holds 32 tracks in every frame after
       the first. The first draw was kept at seeds 1, 2, 4 and 6. At seed
       3 the dimmest ion of the first draw (507 photons) was never
       detected, in the model and in the block before the change, so the
       second draw was kept. At seed 5 the first two draws held 31 tracks
       in the second frame and the third was kept. Before the change, seed
       5 passed on the first draw, because only one frame had to hold 32
       tracks.
   * - ``top.state_track``
     - 3
     - Passed at every seed
   * - ``top.state_track_changes``
     - 2
     - Passed at every seed. In ``aborted_frame_under_tracker_delays`` the
       two frames cut while the record writes were held had no aperture
       read before their abort, and the two sent after idle cycles had 20.
       The frame cut without a delay had 17 to 20 reads before its abort,
       and none at seed 4. Before the change, seed 6 had every aborted
       frame read before its abort.
   * - ``top.state_levels``
     - 2
     - Passed at every seed
   * - ``top.state_series``
     - 1
     - Passed at every seed

``top.state_levels::reads_meet_updates`` and
``top.state_levels::reads_meet_renumbering`` were added after these runs.
Each passed at seeds 1, 2 and 3, run on its own with cocotb's test filter.
Seeds 4 to 6 were not run.

``top.state_levels::reads_meet_reorder`` and
``top.state_levels::reads_meet_clearing`` were added after the runs above.
The whole row, with its six testcases, passed at seeds 1, 2 and 3
(``PXT_SEED=N make test-top.state_levels``), and seeds 4 to 6 were not run.
Each of the two new testcases fails at seed 1 when the model's word 0 of
the restarted or cleared row is changed by one in a copy of the check.

The neighbour-lane and width-round rows were run the same way at seeds 2
to 6.

.. list-table:: Neighbour-lane and width-round rows at seeds 2 to 6
   :header-rows: 1
   :widths: 30 14 56

   * - Row
     - Testcases
     - Result
   * - ``fit.neighbours``
     - 6
     - Passed at every seed, on the fitter before and after the width
       rounds
   * - ``fit.review``
     - 3
     - Passed at every seed, on the fitter before and after the width
       rounds
   * - ``fit.motion``
     - 7
     - Passed at seeds 3 to 6, with estimates at most 0.0093 px² from the
       model. At seed 2 ``test_estimate_lane_counts`` found one position
       0.0161 pixel from the model (``PXT_SEED=2 make test-fit.motion``,
       listed in :doc:`known_issues`)
   * - ``fit.motion_review``
     - 5
     - Passed at every seed
   * - ``top.measure_dense``
     - 1
     - Passed at every seed, records at most 13,684 cycles after the last
       pixel, ``tready`` never low, 64 of 64 ions fitted

On the final RTL the micromotion rows ``fit.motion`` (8 testcases),
``fit.motion_review``, ``track.motion``, ``result.motion``, ``regs``,
``top.motion`` (15 testcases, before ``clip_before_singular_last_round``)
and ``top.motion_scenes`` were run again at ``PXT_SEED`` 2, 3 and 4. Each
passed, except ``fit.motion::test_estimate_lane_counts`` at seed 2, which
gave the same position as before. Only the two fitter rows draw new scenes
from ``PXT_SEED``. The others keep their scenes and change only the
checkers' random draws, so their runs at these seeds repeat the scenes of
seed 1. With ``PXT_TB_SEED`` 2, 3 and 4, which draws new scenes,
``top.motion``, ``top.motion_scenes``, ``top.measure`` and
``top.gate_random`` found the fitter's width table read at the address
written in the same cycle (``a_no_rw_same_addr``) in frames of two or three
ions at seeds 2 and 3, and at seed 4 one estimate 0.11 px² from the model.
For that ion the block had taken the other of two tied matcher placements,
which the specification allows. Both placements gave the position seen,
so the model compared the estimate with the width rounds of its own
placement only. The model now compares an estimate that misses with
each tied placement as well, and the ion passes when one placement gives
both its position and its estimate (Reference model and frame generator,
Ions seen on the ion stream). The reorder scene and the random segments of
``top.motion``, whose plans seed 2 missed, now take the first draw that a
copy of the model shows meeting them (at the default seeds the seed's own
scene), and the row then passed at the default seeds and at
``PXT_TB_SEED`` 2 and 5. With the model's change, ``make test-top.motion``
passed all 16 testcases at the default seeds and at ``PXT_TB_SEED`` 4,
where the log notes that ion as judged on the tied placement in both random
segment testcases. Seeds 2, 3 and 5 were not run again after that change.

The fitter's output now takes the squared widths of every pending
width-table update, so that no read meets the table write, and the rows
were run again on that RTL. ``top.motion::random_motion_segments``,
``top.motion::random_motion_segments_2d`` and
``top.measure::throughput_compact_crystal_2d`` passed at ``PXT_TB_SEED`` 1,
2, 3 and 4 with no checker assertion, each run on its own with cocotb's
test filter (``COCOTB_TEST_FILTER=random_motion_segments
PXT_TB_SEED=N make test-top.motion``). Their positions lay within 0.00202
pixel of the model, and the estimates of the random segments within
0.00145 px². At ``PXT_SEED`` 2, which at the top level changes the
checkers' draws but not the scenes, ``throughput_compact_crystal_2d``
passed as well. The random segments at ``PXT_SEED`` 2, 3 and 4 and the
compact crystal at ``PXT_SEED`` 3 and 4 were not run, for lack of time on
the shared machine.

Every fitter row passed at ``PXT_SEED`` 2 except
``fit.motion::test_estimate_lane_counts``, which again found the position
0.0161 pixel from the model (``PXT_SEED=2 make test-fit.motion``) listed in
:doc:`known_issues`. At seeds 3
and 4, ``fit.motion``, ``fit.motion_review``, ``fit.unit``, ``fit.review``
and ``fit.neighbours`` passed, and the other seven fitter rows were not
run. ``fit.motion_review`` measured the 64-ion frame with two width rounds
at 32,500 cycles at seeds 1 to 4. The unit benches do not read
``PXT_TB_SEED``, so the fitter rows were not run at its values.

The whole ``top.motion`` row was started at ``PXT_TB_SEED`` 2 and 3 on a
machine shared with other work, at a load of about 20 on eight cores, and
reached its 2,400 s limit in the fourteenth of its 16 testcases. The 13
testcases before it ran at both seeds, and 12 passed.
``registers_changed_between_frames`` failed at both. It checks that the
model's motion words are zero in the frames with the estimator off, but
it takes every word after the entries, and the record now ends in the two
rotation words as well, so six words are compared with four zeros. Read
from the check, it failed whatever the scene, while the block's records of
those frames held zero motion words. The check now takes the motion words
alone, and the testcase then passed at the default seeds
(``COCOTB_TEST_FILTER=registers_changed_between_frames make
test-top.motion``). It was not run again at ``PXT_TB_SEED`` 2 and 3.
At the default seeds every testcase of ``top.motion`` and
``top.motion_scenes`` passed in ``make check`` on a clean clone of the final
RTL. ``warm_up_weighs_early_estimates_alike`` and the other testcases of
``top.motion`` at ``PXT_TB_SEED`` 1 and 4, and ``top.motion_scenes`` at
other seeds, were not run on this RTL.

Two plans of ``top.rotate`` were run at more seeds, each time with
``dark_readout_step_zero``, ``step_and_centre_commits`` and
``step_commit_turn`` alone
(``COCOTB_TEST_FILTER='dark_readout_step_zero|step_and_centre_commits|step_commit_turn'``).
``dark_readout_step_zero`` requires ``theta`` within 0.02 rad of 0 after
frame 0, and ``step_and_centre_commits`` every residual ``R`` below 0x40
from the centre move in frame 10 on. The block equalled the model at every
seed, and the misses are listed in :doc:`known_issues`.

.. list-table:: Rotating plans at other seeds
   :header-rows: 1
   :widths: 22 18 18 42

   * - Seed
     - Largest ``|theta|``
     - Largest ``R``
     - Result
   * - Default (4103, 4105)
     - 0.0120 rad
     - 0x1e
     - Passed
   * - ``PXT_TB_SEED`` 1
     - 0.0069 rad
     - 0x31
     - Passed
   * - ``PXT_TB_SEED`` 2
     - 0.0055 rad
     - 0x2b
     - Passed
   * - ``PXT_TB_SEED`` 3
     - 0.0068 rad
     - 0x24
     - ``step_commit_turn`` failed, frame 6 turned by 0.2880 rad
   * - ``PXT_TB_SEED`` 4
     - 0.0080 rad
     - 0x27
     - Passed
   * - ``PXT_TB_SEED`` 5
     - 0.0138 rad
     - 0x22
     - Passed
   * - ``PXT_TB_SEED`` 6
     - 0.0103 rad
     - 0x2e
     - Passed
   * - ``PXT_SEED`` 2
     - 0.0076 rad
     - 0x26
     - Passed
   * - ``PXT_SEED`` 3
     - 0.0220 rad
     - 0x21
     - ``dark_readout_step_zero`` failed
   * - ``PXT_SEED`` 4
     - 0.0114 rad
     - 0x53
     - ``step_and_centre_commits`` failed
   * - ``PXT_SEED`` 5
     - 0.0097 rad
     - 0x8e
     - ``step_and_centre_commits`` failed
   * - ``PXT_SEED`` 6
     - 0.0110 rad
     - 0x3a
     - Passed

``make test`` counts no cover point, so the width-table bypass was
counted with the script of ``make coverage`` on single rows
(``dv/scripts/coverage.py --out DIR ROW``). ``c_out_bypass`` was hit 24
times and ``c_out_bypass_write`` 12 times in ``fit.motion``, and 2 times
and once in ``top.measure::throughput_compact_crystal_2d`` at
``PXT_TB_SEED`` 2.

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
control and 7 data lines out of 820 candidate lines. The matcher
(``match``), fitter (``fit``), Kuhn-Munkres solver (``km``), permutation
search (``perm``), calibration fetch (``cal``), time-shared solver
(``solver``), register counters (``ring``), the fitter's neighbour lanes
(``lanes``) and the state discriminator (``state``) each have a draw of
their own, which leaves reset branches (the ``if (!rst_n)`` line and everything
under it) out of the pool, because every test catches a fault there. Rows
are only ever added, and a row leaves the table only when it does not build
or its line is gone (``mutants.py drop ID``). A testcase that
:doc:`known_issues` lists as failing is not counted when a row is judged,
so that a catching test with a known failure can still catch faults.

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
     - Row id of the catching test in ``dv/units/tests.list`` or
       ``dv/top/tests.list``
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
       fired (also in a run that then went past its time limit) or the
       testbench's cycle watchdog ended a testcase
   * - ``survived``
     - The catching test passed with the fault in place
   * - ``pending``
     - Not run since the row was drawn
   * - ``equivalent``
     - The fault cannot change any output, shown by an equivalence proof,
       and the note gives the proof
   * - ``waived``
     - Not caught and not proved equivalent, with the reason in the note.
       At most two rows may be waived, and none is
   * - ``build_error``
     - The copy did not compile, which is not a kill
   * - ``timeout``
     - The run went past its time limit with no checker assertion in its
       log, which is not a kill
   * - ``baseline_fail``
     - The catching test already fails without the fault
   * - ``stale``
     - The line no longer holds the old text

Run every row with::

   make mutants

Each catching test first runs once on an unmutated copy, and then every
mutant runs in its own copy, ``JOBS`` at a time. The mutants of a test start
as soon as its baseline has passed. In ``make check`` the baselines are read
from the ``make test`` run just made (``MUTANT_BASELINE=build``); a result
that failed, ran at another ``PXT_SEED`` or is older than a file it reads is
not used, and that test runs its baseline on a copy. A mutant run stops at its
first failing testcase, so the verdict does not depend on how fast the
machine gets through the testcases after it. A run that stopped on a
testcase that :doc:`known_issues` lists is made again in full. A run may
take four times as long as its baseline, and at least 120 s, before it
counts as a time-out (``MUTANT_TIMEOUT`` sets another limit in seconds). The target writes each
status back into the table, prints a closing
``mutants: N passed, N failed`` line and fails unless every row is killed,
equivalent or waived, or when more than two rows are waived. To run some rows only, name them::

   python3 dv/mutants/mutants.py run m03 m14

A mutant that survives gets a new directed test in its unit's folder, with
expected values from that unit's model, and its row then names that test.
When the fault cannot change any output, you prove the equivalence instead
with eqy and mark the row equivalent with the proof in the note column::

   python3 dv/mutants/mutants.py prove m26

The proof reads the module that holds the line, with everything below it,
once as it is and once with the fault, and passes only when every partition
is proved. The job and its log are in ``build/mutants/<id>-eqy/``.

.. list-table:: Rows and their status in ``mutants.tsv``
   :header-rows: 1
   :widths: 40 12 12 12 12 12

   * - Draw
     - Drawn
     - Left the table
     - Killed
     - Survived
     - Equivalent
   * - ``main`` (8 control, 7 data)
     - 15
     - 1
     - 14
     - 0
     - 0
   * - ``match`` (2, 2)
     - 4
     - 0
     - 4
     - 0
     - 0
   * - ``fit`` (2, 2)
     - 4
     - 2
     - 2
     - 0
     - 0
   * - ``perm`` (2, 1)
     - 3
     - 0
     - 3
     - 0
     - 0
   * - ``km`` (1, 1)
     - 2
     - 0
     - 2
     - 0
     - 0
   * - ``cal`` (2, 1)
     - 3
     - 0
     - 2
     - 0
     - 1
   * - ``solver`` (1, 2)
     - 3
     - 0
     - 2
     - 0
     - 1
   * - ``ring`` (1, 0)
     - 1
     - 0
     - 1
     - 0
     - 0
   * - ``lanes`` (2, 2)
     - 4
     - 0
     - 4
     - 0
     - 0
   * - ``state`` (2, 2)
     - 4
     - 0
     - 4
     - 0
     - 0
   * - ``micromotion`` (4, 4)
     - 8
     - 1
     - 7
     - 0
     - 0
   * - by hand on the warm-up's shift (1, 1)
     - 2
     - 0
     - 2
     - 0
     - 0
   * - ``rotate`` (4, 4)
     - 8
     - 2
     - 6
     - 0
     - 0
   * - ``rotate_sums`` (1, 1)
     - 2
     - 1
     - 1
     - 0
     - 0
   * - ``rotate_timing`` (1, 0)
     - 1
     - 0
     - 1
     - 0
     - 0
   * - ``rotate_rate`` (0, 1)
     - 1
     - 0
     - 1
     - 0
     - 0
   * - ``fit_mends`` (5, 5)
     - 10
     - 0
     - 9
     - 0
     - 1
   * - by hand, the mended fitter defects put back (3, 0)
     - 3
     - 0
     - 3
     - 0
     - 0

The table holds 71 rows: 68 killed and three proved equivalent by eqy,
and no row is waived. The main-path row ``m08`` left
the table when a bug fix rewrote its line. The fitter row ``m29`` inverted
the condition of an elaboration-time width check, so its copy did not
build, and the fitter row ``m31`` left when the time-shared solver replaced
its line. The fitter rows ``m28`` and ``m30`` were followed to the lines
that now hold the same statements (``m28`` to the solver's scaling stage in
``pxt_fit_scale.sv``), and ``m26``, ``m27`` and ``m32`` to the lines their
statements moved to when the calibration fetch and the solver's update were
mended (``m27`` with the spacing that formatting gave its line). When the
neighbour lanes and the state discriminator landed, ``m28``, ``m30``,
``m33`` and ``m34`` in the fitter, ``m02`` and ``m12`` in the track table
and ``m35`` in the register counters were followed in the same way to the
lines their unchanged statements moved to. When the micromotion estimator
landed, ``m02``, ``m06``, ``m12`` and ``m14`` in the track table, ``m30``,
``m32``, ``m33``, ``m34`` and ``m36`` to ``m39`` in the fitter and ``m43``
in the state discriminator were followed the same way. The statement of
``m38`` stands twice in ``pxt_fit_prep.sv``, and the row follows the
own-ion amplitude multiply, where it stood before. The ``solver`` draw takes its
lines from the files of the time-shared solver, and the ``ring`` draw one
control line from the register counters. No id is used twice, so the first
row of a later draw follows the highest id that ever stood in the table.

The ``lanes`` draw takes its lines from the neighbour mask
(``pxt_fit_nbr.sv``), the column-factor unit (``pxt_fit_prep.sv``) and the
model lane (``pxt_fit_lane.sv``). Its rows ``m36`` to ``m39`` are caught by
``fit.unit``. The ``state`` draw takes its lines from ``rtl/state``, and its
rows ``m40`` to ``m43`` are caught by ``state.unit``, the smoke test against
a direct reading of the chapter. ``state.level`` is the catching test of a
row in ``pxt_state_level.sv``, and none was drawn there.

The ``micromotion`` draw takes 4 control lines out of 72 and 4 data lines
out of 32 from the width rounds' estimate unit (``pxt_fit_motion.sv``),
reciprocal square root (``pxt_fit_rsqrt.sv``) and output stage
(``pxt_fit_out.sv``), caught by ``fit.motion``, and from the track table's
averages (``pxt_track_motion.sv``), caught by ``track.motion``. The job and
site issuer (``pxt_track_issue.sv``) is left out, because it holds issue
logic that the track table had before and ``track.table`` exercises it.
``fit.motion`` kills ``m45``, ``m46``, ``m47`` and ``m50``, and
``track.motion`` kills ``m48`` and ``m49``. ``m44`` loaded a copy of the
species' inverse widths on every cycle but the frame start. The fitter
changes them only while its engine is idle, so no test could see the fault,
and the copy was taken out of the RTL (the width rounds read the fitter's
frame table directly), so the row left the table. ``m51`` rounded a seed of
the reciprocal square root down, which stays within the error the chapter
gave before, and survived ``fit.motion``. The chapter now gives the unit
bit for bit, and ``fit.rsqrt`` kills the row. Every row was run on the tree
with the micromotion estimator with ``python3 dv/mutants/mutants.py run -j
2`` in a few calls rather than one ``make mutants``.

When the average got its warm-up, ``m48`` was followed to the line its
statement moved to, and ``m49`` to the line that now steps the mean by the
shift, whose text reads ``shift`` in place of ``rate``. Two rows were added
by hand on the shift selection, with operators of the list. ``m52`` inverts
the condition that picks the smaller of the count's bit length and the
rate, and ``m53`` turns the bit length's ``i + 1`` into ``i - 1``.
``track.motion`` kills all four (``python3 dv/mutants/mutants.py run -j 1
m48 m49 m52 m53``).

The rate and count saturation tests of ``track.motion`` were also run by
hand, outside the table, on a copy of the tree whose track table and bench
model both took the first estimate at full weight, and on one whose count
wrapped at 256, so that only the values worked in the tests could see the
change. ``test_warm_up``, ``test_rates`` and ``test_count_saturation`` fail
with the first rule, and ``test_count_saturation`` fails with the second.
With only the track table changed to the first rule, both random tests of
``top.motion`` fail against the model. The table has no row for either
fault.

``m26`` turns ``<`` into ``<=`` in a select that takes the smaller of two
values, and when they are equal both arms give the same value (3,963
partitions proved on the line as it now stands). ``m32`` narrows the cast of the constant 2^17 - 1 in a
compare of the solver's update from 27 to 25 bits, which still holds it
(649 partitions proved on the update stage as it now stands). ``m25`` made the checkers fire and then ran past
its time limit, which counts as a kill.

The draws made for rotating mode and for the mended fitter take only the lines
that their change added or touched, given by the commit before the change or
by line ranges, and such a draw is refused when a row already lies on one of
those lines. The ``rotate`` draw takes its lines from the rotation controller,
turn passes, sums, CORDIC and turn pipeline of the track table and from the
lines that rotating mode changed in ``pxt_track.sv`` and in the cost, update,
merge, record and state job units. ``m57`` and ``m59`` left the table when the
products and sums of the turn pipeline and the sums were split into registered
stages for timing, which removed their lines. The ``rotate_sums`` draw then
took one control and one data line from the staged sums (``m62`` and ``m63``),
and ``m63`` left when the sums' products were split once more. The
``rotate_timing`` draw takes the CORDIC lines changed for its two-cycle
iteration. It asks for one control and one data line, but none of those lines
is data path, so it gave ``m65`` alone. The ``rotate_rate`` draw took one data
line of the rate product split into two halves (``m64``). ``track.rotate``
kills ``m54`` to ``m56``, ``m58``, ``m60`` to ``m62``, ``m64`` and ``m65``.
Rows ``m54``, ``m55``, ``m58``, ``m60``, ``m61`` and ``m62`` were followed to
the lines their statements moved to, as were ``m02``, ``m06``, ``m12`` and
``m14`` in the track table, ``m35`` in the register counters and ``m42`` and
``m43`` in the state discriminator.

The ``fit_mends`` draw takes 5 control and 5 data lines from the fitter lines
that the width-table access served by the pending updates, the reset of the
estimate mask, the species pass and the registered operands of the solver's
multiply units changed. ``fit.motion`` kills ``m66``, ``m67``, ``m71``,
``m73`` and ``m75``, ``fit.unit`` kills ``m68``, and ``fit.mac`` kills
``m69``, ``m70`` and ``m72``. ``m74`` casts the slices of the multiply unit's
first operand two bits narrower. The top slice then takes its sign from bit 40
instead of bit 41 of the operand sign-extended to 42 bits, and both bits are
the operand's sign, so eqy proved the row equivalent (1,840 partitions, as its
note records). Three rows, ``m76`` to ``m78``, were written by hand and put
back the defects that the mends removed: an output read of the width table
even when a pending update serves it, so that it can read the address being
written (``m76``), pending updates that stop one cycle short of the table
write (``m77``), and an estimate mask without a reset (``m78``). Their
operator is ``defect``, outside the list above, because each restores the old
RTL instead of applying one operator. ``fit.motion`` kills all three. The
fitter rows were renumbered ``m66`` to ``m78`` after the rotating-mode rows,
so the note of ``m74`` still names ``mutants.py prove m62``. The statuses of
these rows come from runs made when each row was drawn. No complete ``make
mutants`` of all 71 rows is recorded.

Two rows survived at some point and got a new test. ``m14`` set the high
saturation value of a track position to zero, because no unit test drove a
track past the 20-bit range, and ``track.mutants`` now drives one track to
both ends of the range. ``m15`` survived once the detector decided its last
row in a separate set of compares, because the remaining faulty compare only
mattered on the last column, and ``detect.edges`` now finds local maxima on
the last column below zero. ``m16`` and ``m21`` first ran past their time
limits, and the matcher and permutation testbenches now end a hung run by a
cycle watchdog, which kills both.

Formal proofs
-------------

``make formal`` runs every SymbiYosys file in ``dv/formal`` with two proofs at
a time, work folders in ``build/formal``, and prints one line per proof with
its result, its kind and its depth, then a closing ``N passed, N failed``
line. A failed proof, a proof still open after 1,800 s and an undecided
k-induction all count as failures, and so does an unreached cover. CI runs
it as part of ``make check``. In the ``make check`` of a clean clone of
the final RTL, all 36 proofs passed, split over two processes on a machine
that also ran a coverage run and layouts. The proof times in the table
below come from that run. The Kuhn-Munkres proof at four ions took 328 s
and the rotation controller's proof 461 s.

Each unit has its own ``.sby`` file, with one task per proof and one for
its covers, and a property module (``dv/formal/<unit>_prop.sv``) that is
bound into the unit. The FIFO and the skid buffer share one property module,
``dv/formal/pxt_stream_prop.sv``, and their files hold only its bind. The
properties are immediate assertions on registered copies of the signals, because the
Yosys front end proves only those. Every property that a proof states of
the design is also a concurrent assertion in the bound checker of the unit,
mostly in a block marked "Formal properties", so every unit test also checks
it. The only exception is the FIFO's ``out_valid`` rule, which the checker
asserts for flop storage only (see below). Where a proof follows one picked
beat or frame, the checker follows a randomly chosen one the same way, or
keeps a queue of all of them (the fitter's frame order). The harness holds
``rst_n`` low in the first cycle and high after it. Every other input is free
unless an assumption in the property module says otherwise. A tracked-token
argument gives order and content: the solver picks any one accepted beat (or
record), and the harness counts the beats ahead of it. The picked beat must
leave exactly when that count reaches zero, with its data unchanged, and
while it is inside the count must stay below the number held.

Where a unit is too large to prove whole, its property module states the
control that matters and the script cuts the rest: ``cutpoint`` gives the
outputs of a cut block, or a cut register, a free value in every cycle. The
calibration fetch cuts its row reader, the matcher's window load cuts its
candidate table, and the fitter cuts its column-factor unit (with the
neighbour mask inside it), row pipeline and solver, which it reads as black
boxes. The rotation controller (``pxt_track_rotate``) is proved with a
CORDIC and sums whose results are free (``dv/formal/pxt_track_cordic_free.sv``
and ``pxt_track_rot_sums_free.sv``). They keep the ports of the RTL units,
and each run or sum ends after any number of cycles with any value, so the
proof holds whatever the arithmetic gives. The
Kuhn-Munkres solver is proved at two and four ions. Its package constants
come from ``dv/formal/pxt_pkg_km_small.sv`` and its argmin tree, which needs
16 inputs or more, from a behavioural model with the same latency and tie
rule (``dv/formal/pxt_assign_argmin_model.sv``). An inductive proof would
need lemmas on the alternating paths behind each augmentation, which are not
written, so this proof is bounded from reset. At four ions a job that
matches every site finishes in 20 cycles, and a second full job after a
shorter first one ends by cycle 28 (cover of ``pxt_review_km``), so depth 30
covers two jobs in a row but not every longer search. The full-size property runs in the assignment
tests through the checker.

Note that the Yosys front end gives every read of an undriven signal a free
value of its own. A free pick that is read in more than one place must
therefore be registered first, as the event queue properties do, or its
reads disagree and the proof fails on a trace that cannot happen.

.. list-table:: Proofs, with results of that ``make formal`` run
   :header-rows: 1
   :widths: 22 26 18 34

   * - Proof
     - Size
     - Engine
     - Result with ``make formal``
   * - ``pxt_fifo_d2``
     - Width 2, Depth 2
     - abc pdr
     - Full proof, passed in 1.2 s
   * - ``pxt_fifo_d4``
     - Width 2, Depth 4
     - abc pdr
     - Full proof, passed in 2.2 s
   * - ``pxt_skid_prove``
     - Width 2
     - abc pdr
     - Full proof, passed in 1.5 s
   * - ``pxt_frame_store_prove``
     - Full geometry, macro read data free
     - abc pdr
     - Full proof, passed in 20.1 s
   * - ``pxt_result_writer_prove``
     - Full geometry, staging read data free
     - smtbmc (yices), k-induction of depth 12
     - Full proof, passed in 3.7 s
   * - ``pxt_cal_fetch_prove``
     - Full geometry, row reader cut, buffer read data free
     - abc pdr
     - Full proof, passed in 13.6 s
   * - ``pxt_assign_km_i2``
     - 2 ions, argmin model, costs free
     - smtbmc (yices)
     - Bounded, depth 40, passed in 74.0 s
   * - ``pxt_assign_km_i4``
     - 4 ions, argmin model, costs free
     - smtbmc (yices)
     - Bounded, depth 30, passed in 328 s
   * - ``pxt_match_load_prove``
     - Full size, candidate positions free
     - abc pdr
     - Full proof, passed in 34.3 s
   * - ``pxt_perm_events_prove``
     - Full size
     - abc pdr
     - Full proof, passed in 18.8 s
   * - ``pxt_result_events_prove``
     - Full size
     - abc pdr
     - Full proof, passed in 164.5 s
   * - ``pxt_fitter_prove``
     - Full size, fit computation cut, RAM read data free
     - smtbmc (yices), k-induction of depth 4
     - Full proof, passed in 5.1 s
   * - ``pxt_track_rotate_prove``
     - Full size, CORDIC and sums free
     - abc pdr
     - Full proof, passed in 461 s
   * - ``*_cover``
     - As the proof of the same unit
     - smtbmc (yices), bounded
     - Every cover reached within 12 (skid), 16 (FIFO), 20 (frame store), 24
       (Kuhn-Munkres), 30 (result writer, permutation events, event queue),
       40 (calibration fetch, fitter), 48 (rotation controller, in 187 s) and
       50 (matcher window load) cycles

The cover runs show that the assumptions leave the interesting cases
reachable: a full buffer, a beat that waited behind a full one, a freed and
an aborted bank, a held and an early row read, a published, a failed and a
discarded record, a state discriminator read accepted before its frame is complete,
a bank that only the state port still holds, and a state report series
taken beside an order report. The other units reach eight bursts outstanding, a 16-beat
burst and one that ends at a page boundary, a four-ion job with every site
matched and one with an ion on another site, a reorder held while a report
waits, a pending event that drains while the result stream is held, a
merged rotation event that drains while the ion-lost register is occupied,
both fitter halves full, a frame that waited behind another, a rotation
lost on the second rejected frame of a run, a coasted frame inside a run
and a locked event. The matcher
covers reach only two held windows and a load that starts beside one,
because four held windows need more than 70 cycles, beyond the time of a
cover run.

Rotating mode added ``pxt_track_rotate_prove`` and its cover task, and the
event queue proof now follows rotation events into a sixth pending
register.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Proved properties
   * - ``pxt_fifo``, ``pxt_skid``
     - No beat is lost, duplicated, reordered or changed. ``count`` (for the
       skid buffer, the beats inside) follows pushes and pops and never
       exceeds the depth. ``in_ready`` is low exactly when the buffer is full,
       so a push is never accepted when full. ``out_valid`` is high exactly
       when a beat is held, and a stalled output keeps its data.
   * - ``pxt_frame_store``
     - A bank is never allocated while busy, nor while any of the three
       readers (detector, matcher and state discriminator) holds it, a
       reader holding a bank from its first accepted request to its release.
       A bank is freed only after all three readers have released it. Within a frame ``rows`` never decreases and
       ``complete`` and ``aborted`` never clear. A free bank keeps no frame
       state. A read of row r inside the window is accepted only when
       ``rows`` > r or the bank is complete or aborted, and only for a busy
       bank. A write goes only to a busy bank that is neither complete nor
       aborted, and each bank sees at most one access a cycle. Every response
       of every reader comes exactly four cycles after its request.
   * - ``pxt_result_writer``
     - ``RING_HEAD`` moves only by one slot (wrapping at ``RING_SLOTS``), or
       to 0 after a clear. It moves only when no burst is outstanding, at
       least one response has returned and every response since the last
       record was OKAY. ``result_count_record_written`` pulses exactly when
       the head moves. Records finish in the order of their first words,
       each with exactly one outcome (an event or a discard), and a
       frame-done or error event carries the frame number of its own record.
       Burst k of a record has offset 128k in its slot and 16 beats, the
       last burst the rest of the record. The beats of each burst follow in
       order with ``m_axi_wlast`` on the last, before, with or after the
       address handshake, but never before the address is valid, and a
       record finishes only after all its beats.
   * - ``pxt_cal_fetch``
     - Every burst has at most 16 beats and ends within the 4 KB page it
       starts in. At most eight bursts are outstanding, counted from the
       accepted address to the last beat. Every beat of an outstanding burst
       finds its descriptor, and a beat is written to a row buffer or the
       list only if a burst was outstanding when it was accepted. In the
       cycle after reset ``arvalid`` and ``rready`` are low.
   * - ``pxt_assign_km``
     - No site is held by two ions, and a matched answer names an ion that
       holds the site asked for, so the answer is a partial permutation.
   * - ``pxt_match_load``
     - At most four windows are held from the start of their load to the end
       of their fit output. A load starts, and each of its row reads is
       issued, only while fewer than four are held, and every read carries
       the slot of the window being loaded. A slot is therefore never
       refilled before its window has left.
   * - ``pxt_perm_events``
     - A declared reorder is raised in the next cycle or held in the merge
       register, which stays occupied with a count of one or more until it
       raises the reorder. An order-acquired event is raised two cycles after
       its frame. An order report that is not taken stays valid and
       unchanged.
   * - ``pxt_result_events``
     - Every state-changing event (any kind but frame done), and every order
       report taken, enters the queue or the pending register of its kind.
       A pending register stays occupied until its event enters the queue,
       and an event leaves the queue in its turn with its own kind, whether
       ``m_axis_res_tready`` is held low or not, with the events of a state
       report series taken in the same cycle counted ahead of it. Apart from
       state report series, which the proof does not follow, only frame-done
       events are dropped, and the queue never holds more than eight. The
       rotation event has a pending register of its own, the sixth.
   * - ``pxt_track_rotate``
     - A loss comes exactly on a rejected frame that brings the run of
       rejected frames to ``ROT_COAST``, and only on a rejected frame. An
       accepted or acquiring frame ends the run, and a coasted frame
       neither counts nor ends it. A frame has at most one outcome
       (coasted or rejected), an acquiring frame none. Every rotation event
       is well formed, with either the locked or the lost payload, and a
       frame sends at most one of each. Every loss sends its lost event
       within its frame and no lost event comes without a loss, and a
       locked event comes exactly on the first accepted frame after a
       clear.
   * - ``pxt_fitter``
     - The engine works only on a full window half and the input side writes
       only the half it fills. With both halves full the input waits on the
       half the engine holds. A full half is emptied only when its EOF beat
       leaves, frames leave in the order they arrived, and each EOF beat
       carries the frame number it arrived with. A round reads the round
       table of the round before it and never the one being written, and the
       output reads the table of the last round.
   * - ``pxt_cover_match_tag``
     - The read tag FIFO of ``pxt_match_load`` holds exactly the reads
       accepted in the last four cycles, so at most four of its eight places
       are used and it never refuses a tag. k-induction of depth 4.
   * - ``pxt_cover_fit_rows``
     - The row pipeline of the fitter sends no two systems within five
       cycles, whatever the round starts and set inputs do. k-induction of
       depth 30, with the tag pipeline mapped to flops.
   * - ``pxt_cover_fit_queue``
     - Under that spacing the solver queue of ``pxt_fit_solve`` holds at most
       one system and never refuses one, whatever the round starts do.
       k-induction of depth 8.

The result writer proof also asserts, and proves, lemmas on the internal
state of the staging buffers, the burst counters and the write data FIFO, because plain k-induction
needs them. The calibration fetch (address alignment, the descriptor count
and the count of open bursts), the event queue (the place of the followed
event), the fitter (the output queue and the followed frame) and the solver
schedule (the period phase of each system) carry such lemmas too, so that
PDR or k-induction closes. They are proof aids and are not in the checker.

The environment is restricted by these assumptions:

* Frame store: a sof beat only while ``store_ingest_bank_free`` is high, a
  row number that never decreases within a frame, each of the three readers
  releases a bank once and only after it is complete, and no reader asks
  for a bank that it has released or releases in the same cycle.
* Result writer: a record of at most 196 words, a fixed ``RING_SLOTS`` of 2
  or more, and a write response only for a burst whose address and last
  beat were both accepted, as AXI requires.
* Calibration fetch: a window of 16 to 512 by 8 to 128 pixels, and map
  bases, stride and list base that are multiples of 8 (the register rules).
  Read beats may arrive in any cycle, also when no burst owes one. The row
  reader is cut, so buffer releases and frame ends come at any time.
* Kuhn-Munkres solver: one job at a time, its shape and skip costs fixed
  until it is done, and stored rows that only grow, up to the site count.
* Matcher window load: the count of windows sent to the fitter steps by
  one at most and stays below the count started. ``pxt_matcher_chk``
  asserts this of the RTL (``a_slots_order``).
* Permutation events: frames end at least two cycles apart, which
  ``pxt_perm_chk`` asserts (``a_frame_spacing``).
* Event queue: event kinds up to order report, an order report offered
  until it is taken, and state report series of one to seven events.
  ``pxt_result_chk`` asserts the length (``a_series_beats``).
* Fitter: solver results only inside a round, at most one an ion, which
  ``pxt_fitter_chk`` asserts (``a_update_in_round``).
* Matcher tag FIFO: a response exactly four cycles after each accepted read
  and at no other time, which the frame store proof proves.
* Fitter row pipeline: a template size of 5 or more for the set being
  issued. Column preparation copies it from the frame context, and the
  registers refuse sizes other than 5, 7 and 9. ``pxt_fitter_chk`` asserts
  it (``a_rows_size``).
* Fitter solver queue: no two systems within five cycles, which
  ``pxt_cover_fit_rows`` proves and ``pxt_fitter_chk`` asserts
  (``a_sys_spacing``).
* Rotation controller: one frame at a time, a frame starting only after
  the output pass of the one before has ended, one output pass a frame,
  started after the frame's start, and live ``ROT_*`` values that stay
  unchanged while a frame is in flight.

The following is not proved, and only simulation checks it:

* The FIFO on RAM storage (above 4,096 bits). Its size cannot be reduced
  below that threshold, so the proof covers the flop storage only. On RAM
  storage ``out_valid`` follows ``count`` by the read latency, so the
  checker asserts the ``out_valid`` rule for flop storage only.
* Pixel and record data. The macro and staging RAMs are replaced by free
  read data (``dv/formal/pxt_ram_sp_free.sv``, ``pxt_ram_1r1w_free.sv``),
  and the data outputs are cut, so the proofs cover control only.
* Progress that is not bounded by construction, such as a held frame-store
  request being accepted in the end, or a record finishing.
* The merge counts and payloads of the event queue of ``pxt_result``, and
  the order of events against each other. The proof follows one event
  through the queue, so it shows that none is lost and that each leaves in
  its turn, but not what a merged message holds, such as the OR of the
  payloads that a merged rotation event carries. ``result.rotation`` and
  the top-level environment check that OR.
* The state report series in the event queue: the rule that takes a series
  whole or drops it whole, the drop count and the events of a taken series.
  ``pxt_result_chk`` asserts them (``a_series_rule``, ``a_series_counted``,
  ``a_series_queued``, ``a_series_beat``).
* The state discriminator, which has no proof. ``pxt_state_chk`` asserts its
  handshakes, frames in flight, releases, reports and record words in every
  test that builds it, and that a rotating frame whose job is not from the
  frame before it reads no pixel and reports no track discriminated
  (``a_stale_no_read``, ``a_stale_report``).
* The arithmetic of rotating mode, which the proof of the rotation
  controller leaves free: the CORDIC, the turns, the sums and the residual
  test, and with them ``theta``, ``omega``, ``delta`` and which outcome the
  lock rule gives a frame. ``track.rot_arith`` compares the units bit for
  bit with the model, ``pxt_track_rot_chk`` asserts their run, latency and
  hold rules wherever they are built, and ``track.rotate`` and the
  top-level rows compare every rotation word with the model.
* The neighbour store of the fitter, which lies in the cut blocks.
  ``pxt_fitter_chk`` asserts that the row pipeline reads only sets that it
  has taken and that the column-factor unit writes only sets that the
  pipeline has not taken (``a_store_read``, ``a_store_write``).
* The Kuhn-Munkres solver at 64 ions and beyond the bounded depth. The
  checker asserts the same property at full size in every assignment test.
* The window writes of the matcher (the slot each response row is written
  to) and the reads of the MAC array and the fit output. They depend on the
  response tag FIFO and on the search, and the checker asserts them in the
  matcher tests (``a_slot_write``, ``a_slots_held``).
* The fit computation of the fitter: neighbour mask, column factors, row
  pipeline and solver, which the proof cuts.
* The credit of the FIFOs that are pushed against their own count and leave
  ``in_ready`` unused. These are the output queue of the fitter and the
  search site, state site and record FIFOs of the track table.
  ``pxt_fitter_chk`` and ``pxt_track_chk`` assert that none of them is
  offered a push that it refuses (``a_out_push``, ``a_perm_site_push``,
  ``a_state_site_push``, ``a_rec_push``).
* The schedule that keeps the rotation, ion-lost and motion events of the
  track table apart. They share its event output, and ``pxt_track_chk``
  asserts that no two of them come in one cycle (``a_events_apart``).
* The width table of the fitter. ``pxt_fitter_chk`` asserts that the species
  pass never meets a width-round update (``a_species_pass``), that an
  output read of an ion whose table write is still to come takes its
  squared widths from the pending updates, so that every estimate uses the
  ion's last update (``a_out_bypass``, ``a_out_widths``), that every table
  write comes ``RsqrtStages`` cycles after its update
  (``a_width_write_latency``), and that the estimate mask and its count are
  known from reset (``a_estimated_known``).
* A read beat that arrives while an accepted burst still owes beats. The
  fetch cannot tell it from that burst's data, because every read uses ID 0.
  Beats that no accepted burst owes are proved never taken.

The seven assertions of the credit FIFOs, the event output and the width
table were each seen to fail on a copy of the tree, outside the repository,
with one fault in its RTL and the row cut to the testcases given here:

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Fault
     - Row and testcases
     - Assertion that failed
   * - Issuer ``Latency`` of 1 in ``pxt_track_search`` and
       ``pxt_track_state_job``
     - ``track.table``, ``test_site_backpressure`` and
       ``test_state_job_stalls``
     - ``a_perm_site_push``, ``a_state_site_push``
   * - Record credit without its second stage
     - ``track.table``, ``test_chain_motion`` and ``test_random_frames``
     - ``a_rec_push``
   * - Motion event valid ORed with the ion-lost one
     - ``track.motion``, ``test_lost_and_merged``, ``test_reorder`` and
       ``test_random_motion``
     - ``a_events_apart``
   * - Species pass that never ends
     - ``fit.motion``, ``test_estimate_amplitudes``
     - ``a_species_pass``
   * - Bypass register that names the ion of the update before the last
     - ``fit.motion`` and ``fit.motion_review``, all testcases
     - ``a_out_widths``, and ``a_out_bypass`` in
       ``test_estimate_first_ion_only``
   * - Output queue one place shorter than its credit
     - ``fit.unit``, ``test_random_frames``
     - ``a_out_push``

Of the testcases of ``fit.motion`` and ``fit.motion_review``, only
``fit.motion::test_estimate_first_ion_only`` read an ion before its
width-table write in that run, so it is the one that exercises
``a_out_bypass``. ``fit.motion::test_estimate_read_at_table_write`` was
added since. Its every frame reads its last estimated ion in the cycle of
that ion's width-table write, and the testcase fails unless it counts one
such read a frame.

Coverage
--------

Line and branch coverage is measured on Verilator, because the simulator
of ``make test`` counts neither. ``make coverage`` runs
``dv/scripts/coverage.py``, which builds the design of every row of
``dv/units/tests.list`` and ``dv/top/tests.list`` with ``--coverage-line``,
``--coverage-user`` and ``--assert`` through cocotb's Verilator runner, runs
the row's cocotb module on it with the bound checkers in, and merges the
coverage data of all rows. A design is built once for each toplevel, file
list and set of parameters and defines, and every row that shares them
reuses it. Builds and runs share ``JOBS`` slots. The builds are queued
largest first, and the rows of a design are queued, longest first, as soon
as it is built, so the unit rows run while the ``pxt_top`` build is still
going. Each row's time-out is three times the one in its tests list,
because the runs with coverage counters take up to three times as long as
in ``make test``, and a build gets two hours. Run times are given below
with the figures.

The builds waive two Verilator warnings that their options bring up. The
checkers compare narrow fields with 32-bit parameters (``WIDTHEXPAND``, in
``dv/checkers`` only). The line counters inside the constant loops of
``pxt_fit_sum`` keep Verilator from folding the loop conditions, so it
reports latches there that the lint build without counters does not see
(``LATCH``, in that file only).

The target writes these files to ``build/coverage``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``summary.txt``
     - Line and branch coverage per RTL unit folder, the verdict of every
       row, the function bodies left out, the shipped RTL files that no row
       measured, and every uncovered line and arm
   * - ``annotated/``
     - Every RTL source with the count of each coverage point, where
       ``%000000`` marks a point never reached
   * - ``merged.dat``, ``rtl.info``
     - Merged data of all rows, and the RTL part of it as an lcov file
   * - ``tests/ID/``, ``builds/``
     - Log, ``results.xml`` and ``coverage.dat`` of each row, and the
       Verilator builds

A line counts when it carries a coverage point, so declarations and
continuous assignments without a ``?:`` are not counted. A branch is an arm
of an ``if`` (an implicit ``else`` included), a ``case`` item or a ``?:``
operator. A line or an arm is hit when any instance of its module reached
it in any row. The results of the rows are judged by
``dv/check_results.py`` as in ``make test``, so a failing testcase listed in
:doc:`known_issues` does not fail the target, and ``summary.txt`` marks its
row ``known``.

The target fails (exits non-zero) in each of these cases:

* A row does not build, does not run or times out.
* The simulator exits with an error, even when every testcase passed.
* A testcase fails that :doc:`known_issues` does not list.
* Line coverage or branch coverage is below 90%, in total or in any unit
  folder.
* A cover point of the test plan was never hit, or the data of the rows
  holds no cover point at all.

The figures per unit folder and in total are printed at the end of the run,
and a unit folder below 90% is marked ``<``. A shipped RTL file of
``rtl/pxt.f`` that carries no coverage point in any row is listed in
``summary.txt``, so that a file which no row builds cannot raise the figures
unseen.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are ``cover property`` statements in
cover modules of their own, which are bound like the checkers and compiled
into every run of ``make test`` and ``make coverage``. ``pxt_top_cov`` is
bound into ``pxt_top`` and holds the cases that need the whole block. Each
of ``pxt_detector_cov``, ``pxt_matcher_cov``, ``pxt_fitter_cov``,
``pxt_track_cov``, ``pxt_state_cov`` and ``pxt_result_cov`` is bound into
its unit, so that the
unit rows and the top-level rows both count towards its points. Their binds
are in ``dv/checkers/binds/*_cov_binds.sv``. ``make coverage`` reads the
points from the coverage data of every row, adds up the hits of each point
over all rows and instances, and lists every point with its count and the
rows that hit it in ``summary.txt``. A point that no row hits fails the
target. ``make test`` does not count cover points, because its simulator
writes no coverage data.

A FIFO counts as full when its ``in_ready`` is low after reset, which for
``pxt_fifo`` happens exactly when it holds ``Depth`` beats. The event queue
of ``pxt_result`` is full when it holds eight events. Some points of
``pxt_top_cov`` are judged from the record stream, because the records hold
the position of every track, coasting tracks included:

* Two ions are within one PSF width when the x positions of two held
  entries of one record differ by less than the larger PSF width of their
  two species (``SH_PSF``). The x axis is the axis of a linear chain.
* A record shows a zig-zag when it is in linear mode, at least two held
  entries lie above and two below the middle of the y range of its entries,
  and that range is larger than the smallest PSF width of its species.
* A swap counts as a close-pair swap when the permutation search raises a
  reorder event whose frame is at most six frames after a record with two
  ions within one PSF width.
* A dark ion coasts beside a lost one when an ion-lost event names a site
  that coasted in the same record as a neighbouring site (site ``s - 1`` or
  ``s + 1``), with no reorder declared in any record since.
* A mode change is in flight when a commit was pending while a frame was
  being received, and the mode of the active set differs within three
  cycles of its capture.
* A malformed frame is under backpressure when an abort cause is counted in
  a frame in which the pixel stream, the AXI write address or data channel
  or the result stream held a beat back.

.. list-table:: Cover points and the rows seen to hit them
   :header-rows: 1
   :widths: 28 20 34 18

   * - Point
     - Module
     - Case
     - Hit by
   * - ``c_close_pair_swap``
     - ``pxt_top_cov``
     - Two ions within one PSF width during a swap
     - ``top.order`` (``swap_through_close_pass``)
   * - ``c_close_pair_zigzag``
     - ``pxt_top_cov``
     - Two ions within one PSF width during a zig-zag transition
     - ``top.clean``, ``top.clean_random``
   * - ``c_edge_clipped_template``
     - ``pxt_top_cov``
     - An ion at the window edge whose template is clipped (a fit-window
       row with pixels outside the window)
     - ``top.fit``
   * - ``c_saturated_pixel``
     - ``pxt_top_cov``
     - A saturated pixel (code 0x7FFF) written to the frame store
     - ``top.cal``
   * - ``c_dark_coast_neighbour_lost``
     - ``pxt_top_cov``
     - A dark ion coasting beside a neighbour that is then lost, no reorder
       declared
     - ``top.order``
   * - ``c_mode_change_in_flight``
     - ``pxt_top_cov``
     - A change of mode committed while a frame is in flight
     - ``top.order``
   * - ``c_malformed_under_backpressure``
     - ``pxt_top_cov``
     - A malformed frame while a port sees backpressure
     - ``top.cal``
   * - ``c_ring_full``
     - ``pxt_result_cov``
     - A record dropped because the ring is full
     - ``result``, ``result.review``
   * - ``c_axi_read_error``
     - ``pxt_top_cov``
     - A calibration read answered with an error
     - ``top.cal``
   * - ``c_axi_write_error``
     - ``pxt_result_cov``
     - A record write answered with an error
     - ``result``, ``result.review``
   * - ``c_tmpl_write_refused``
     - ``pxt_top_cov``
     - A template write refused because a frame uses its set
     - ``top.templates``
   * - ``c_ion_65``
     - ``pxt_track_cov``
     - More than 64 ions for one frame (the 65th ion)
     - ``track.table``
   * - ``c_candidate_129``
     - ``pxt_detector_cov``
     - More than 128 candidates in one frame (the 129th candidate)
     - ``detect.unit``
   * - ``c_reorder_held_in_search``
     - ``pxt_top_cov``
     - A reorder held in the search behind an order-report series (raised
       with a merged count)
     - ``top.order``
   * - ``c_reorder_merged_in_queue``
     - ``pxt_result_cov``
     - A reorder event merged into a pending register of the event queue
     - ``top.order``
   * - ``c_full_fit_out``
     - ``pxt_fitter_cov``
     - ``u_out`` of ``pxt_fitter`` full
     - ``fit.unit``
   * - ``c_full_fit_queue``
     - ``pxt_fitter_cov``
     - ``u_queue`` of ``pxt_fit_solve`` full
     - unreachable, proved (see below)
   * - ``c_full_match_tag``
     - ``pxt_matcher_cov``
     - ``u_tag_fifo`` of ``pxt_match_load`` full
     - unreachable, proved (see below)
   * - ``c_full_match_result``
     - ``pxt_matcher_cov``
     - ``u_result_fifo`` of ``pxt_match_out`` full
     - ``match.fifos``
   * - ``c_full_match_row``
     - ``pxt_matcher_cov``
     - ``u_row_fifo`` of ``pxt_match_out`` full
     - ``match.unit``
   * - ``c_full_track_record``
     - ``pxt_track_cov``
     - ``u_fifo`` of ``pxt_track_record`` full
     - ``track.table``
   * - ``c_full_track_search``
     - ``pxt_track_cov``
     - ``u_fifo`` of ``pxt_track_search`` full
     - ``track.table``
   * - ``c_full_result_w``
     - ``pxt_result_cov``
     - ``u_w_fifo`` of ``pxt_result_writer`` full
     - ``result``, ``result.review``
   * - ``c_full_event_queue``
     - ``pxt_result_cov``
     - Event queue of ``pxt_result_events`` full (eight events)
     - ``result``

The last column names rows that hit each point. The complete run of
``make coverage`` below hit all 22 reachable points of this table, and its
``summary.txt`` lists every row and instance that hit each one.

The neighbour lanes, the state discriminator and the micromotion estimator
added the points below. The last column names the rows written to reach
each one. The complete run below hit every one of them, and for the
micromotion points the column gives the rows that hit them there.

.. list-table:: Cover points added with the neighbour lanes and the state discriminator
   :header-rows: 1
   :widths: 28 20 34 18

   * - Point
     - Module
     - Case
     - Aimed at by
   * - ``c_no_pass``, ``c_one_pass``, ``c_eight_passes``
     - ``pxt_fitter_cov``
     - An ion-round with no neighbour pass, with one and with eight
     - ``fit.neighbours``, ``fit.review``
   * - ``c_partial_pass``, ``c_full_pass``
     - ``pxt_fitter_cov``
     - A neighbour pass with fewer than eight lanes on, and one with all
       eight
     - ``fit.neighbours``
   * - ``c_sets_ahead``
     - ``pxt_fitter_cov``
     - The column-factor unit holding its next ion while the store set it
       needs is still in use
     - No row aims at it alone
   * - ``c_state_job_stall``, ``c_state_site_stall``
     - ``pxt_track_cov``
     - A state job and a state site beat held by the discriminator
     - ``track.table``
   * - ``c_aperture_clipped``, ``c_aperture_saturated``
     - ``pxt_state_cov``
     - An aperture clipped by the window, and one with a saturated pixel
     - ``state.unit``, ``top.state_scenes``
   * - ``c_hold_rate_zero``, ``c_hold_flag``
     - ``pxt_state_cov``
     - Levels held by a rate of 0, and by a clipped or saturated count
     - ``state.unit``, ``top.state_scenes``
   * - ``c_band_high``, ``c_band_low``
     - ``pxt_state_cov``
     - The level separation clamped at the upper and at the lower end of
       the band
     - ``state.unit``, ``state.cov``
   * - ``c_level_key_reset``, ``c_level_fresh``
     - ``pxt_state_cov``
     - Levels of a known site reset because its key changed, and a fresh
       site
     - ``state.unit``, ``top.state_track``
   * - ``c_report_seven``
     - ``pxt_state_cov``
     - A report series of seven events
     - ``state.cov``
   * - ``c_report_during_abort``
     - ``pxt_state_cov``
     - A report offered while a bank is aborted
     - ``state.unit``
   * - ``c_record_held``
     - ``pxt_state_cov``
     - Record words held until their state fields are made
     - ``state.unit``
   * - ``c_window_wait``, ``c_window_during_update``
     - ``pxt_state_cov``
     - A level window read held back by classification or the remap, and
       one made while classification writes levels back
     - ``state.unit``
   * - ``c_state_series_taken``, ``c_state_series_seven``
     - ``pxt_result_cov``
     - A state report series taken into the event queue, and one of seven
       events
     - ``result.state``
   * - ``c_state_series_dropped``, ``c_state_series_pending``
     - ``pxt_result_cov``
     - A series dropped, and one dropped with room in the queue because a
       pending register is occupied
     - ``result.state``
   * - ``c_state_report_dropped``
     - ``pxt_top_cov``
     - A state report series dropped and counted at the top level
     - ``top.state_events``
   * - ``c_state_report_under_backpressure``
     - ``pxt_top_cov``
     - A state report offered while the result stream is held
     - ``top.state_events``
   * - ``c_motion_estimated``, ``c_motion_converged``,
       ``c_motion_clipped``, ``c_motion_singular``, ``c_motion_saturated``
     - ``pxt_fitter_cov``
     - An ion beat with each motion flag set
     - ``fit.motion``, ``top.motion``, and for all but the singular and
       saturated flags ``fit.accuracy_ci`` and ``top.measure``
   * - ``c_band_clip``
     - ``pxt_fitter_cov``
     - A squared width clamped to the band
     - ``fit.motion``, ``fit.accuracy_ci``, ``top.measure``, ``top.motion``
   * - ``c_one_width_round``, ``c_two_width_rounds``
     - ``pxt_fitter_cov``
     - A frame fitted with one width round, and one with two
     - ``fit.motion``, ``fit.motion_review``, ``fit.accuracy_ci``,
       ``top.motion``
   * - ``c_alarm_rise``, ``c_alarm_fall``, ``c_alarm_lost``
     - ``pxt_track_cov``
     - A motion alarm that rises, one that falls, and a track lost with its
       alarm up
     - ``track.motion``
   * - ``c_refused_clipped``, ``c_refused_singular``,
       ``c_refused_saturated``
     - ``pxt_track_cov``
     - An estimate kept out of the average for each of its three flags
     - ``track.motion``
   * - ``c_motion_merged``
     - ``pxt_result_cov``
     - A motion event merged into its pending register
     - ``result.motion``

In the complete run ``c_window_wait`` and ``c_window_during_update`` were
hit by ``state.unit`` and ``top.state_levels``, the zig-zag point by
``top.clean`` and ``top.clean_random``, and the swap point once, by
``top.order::swap_through_close_pass``. In the records of ``swap_in_linear_chain`` the x positions
of any two tracks stay at least 25.7 pixels apart in every frame, and in
``zigzag_transition_close_pair`` at least 20 pixels, although the scenes of
``dv/model/frames.py`` move the two ions past each other in x (swap) or to
within the larger PSF width of the pair in x (zig-zag). The cost formula of
the Tracking chapter suggests why for the swap. A site whose ion moves 6.4
pixels in one frame, as in the first frame of the transit, costs 655, while
leaving the site and the ion unmatched costs 512 with the reset value of
``ASSIGN_SKIP``, so the two sites coast through the transit and never move
towards each other. The slow tests spread the swap and the zig-zag transition
over eight frames each, with ``ASSIGN_SKIP`` at 0x04000400, and the
zig-zag declares no reorder. Since a
coasting track stands still, the coasting site of the eight-frame swap stays
2.71 pixels from its partner, above the 2.0-pixel PSF width, so
``swap_through_close_pass`` spreads the swap over 24 frames with a coast
limit of 6. Its tracks come to 0.53 pixel of each other, and the swap is
still declared once at the right site.

Two points cannot be reached and are listed in ``UNREACHABLE_COVERS`` of
``dv/scripts/coverage.py`` with their proofs, so that they do not fail the
target. The tag FIFO of ``pxt_match_load`` has eight entries, and the frame
store answers every read exactly four cycles after it is accepted, so at
most four tags wait in it (``pxt_cover_match_tag``). The solver queue of
``pxt_fit_solve`` has two places. The row pipeline sends no two systems
within five cycles, because every window has five rows or more and each row
takes at least one cycle to issue, and the solver takes a system on the
first cycle of every five, so at most one place is used
(``pxt_cover_fit_rows`` and ``pxt_cover_fit_queue``). The checkers assert
both bounds in every test (``a_tag_fifo_level``, ``a_sys_spacing``,
``a_solve_queue_level``).

The result FIFO of ``pxt_match_out`` was once listed as unreachable too,
because it never filled under the fit-stream holds of ``match.unit``. It
fills when the fit stream holds the SOF beat of a frame while four windows
are scored, as ``match.fifos`` shows. No result is lost, because a load
starts only while fewer than four windows are held, so at most four results
wait (``a_result_fifo_room``).

Rotating mode and the mended fitter added the points below, and
``c_record_198_words`` took the place of ``c_record_196_words``, which the
complete run below hit with ``result.motion``. The last column names the
rows written to reach each point. No ``make coverage`` run on this RTL is
recorded, so which rows hit them is not measured.

.. list-table:: Cover points added with rotating mode and the mended fitter
   :header-rows: 1
   :widths: 28 20 34 18

   * - Point
     - Module
     - Case
     - Aimed at by
   * - ``c_rot_accepted``, ``c_rot_coasted``, ``c_rot_rejected``,
       ``c_rot_lost``, ``c_rot_locked``, ``c_rot_acquired``
     - ``pxt_track_cov``
     - An accepted, a coasted, a rejected and a lost frame, a locked event
       and an acquiring frame
     - ``track.rotate``, ``top.rotate``
   * - ``c_rot_coast_count``, ``c_rot_coast_half``
     - ``pxt_track_cov``
     - A frame that coasts on ``ROT_MIN`` alone, and one that coasts on the
       half rule alone
     - ``track.rotate``
   * - ``c_rot_reject_limit``, ``c_rot_reject_residual``
     - ``pxt_track_cov``
     - A frame rejected on ``|delta|`` alone, and one on the residual alone
     - ``track.rotate`` (``test_lock_tests_alone``)
   * - ``c_rot_k_gap``
     - ``pxt_track_cov``
     - A prediction over a frame gap (``k`` > 1)
     - ``track.rotate``, ``top.rotate``
   * - ``c_rot_step_change``
     - ``pxt_track_cov``
     - A change of ``ROT_STEP`` on a frame that keeps its tracks
     - ``track.rotate``, ``top.rotate``
   * - ``c_rot_rejected_record``
     - ``pxt_track_cov``
     - The record of a rejected frame
     - ``track.rotate``, ``top.rotate``
   * - ``c_rot_64_sites``
     - ``pxt_track_cov``
     - A rotating frame that starts with 64 tracks held
     - ``track.rotate``, ``top.measure``
   * - ``c_rot_wrap_up``, ``c_rot_wrap_down``
     - ``pxt_track_cov``
     - ``ROT_ANGLE`` wrapping through a whole turn, upwards and downwards
       (angle wrap)
     - ``track.rotate``
   * - ``c_lost_at_coast_three``, ``c_coasted_between_rejects``
     - ``pxt_track_rotate_chk``
     - A loss with ``ROT_COAST`` 3, and a coasted frame inside a run of
       rejected frames
     - ``track.rotate``, ``top.rotate``
   * - ``c_rotation_merged``, ``c_rotation_beside_lost``
     - ``pxt_result_cov``
     - A rotation event merged into its occupied pending register, and the
       rotation register occupied while the ion-lost one is
     - ``result.rotation``, ``top.rotate_events``
   * - ``c_record_198_words``
     - ``pxt_result_cov``
     - A record of 64 ions with its motion section and rotation words, 198
       words, taken whole
     - ``result.motion``, ``result.rotation``, ``top.clean``,
       ``top.measure``
   * - ``c_rotating_stale``
     - ``pxt_state_cov``
     - A track of a rotating frame whose job is not from the frame before
       it, left undiscriminated
     - ``state.unit``, ``top.rotate``
   * - ``c_out_bypass``, ``c_out_bypass_write``
     - ``pxt_fitter_cov``
     - An output read served by the pending width updates, and one in the
       cycle of the width-table write
     - ``fit.motion``

The figures below come from ``make coverage`` on the final RTL of this
release, with all 102 rows of the tree, the long rows included, and every
testcase passing (497). The tree was that before the matcher and fitter
benches filled every pass-through context field with random values, and
before the elaboration checks of the fitter's and the track table's widths,
which change no logic (see :doc:`synthesis`). The run found 90 cover
points: 88 hit and the 2 unreachable ones below.

.. list-table:: Coverage of the RTL, measured by ``make coverage``
   :header-rows: 1
   :widths: 22 13 13 13 13

   * - Unit folder
     - Lines
     - Line coverage
     - Branches
     - Branch coverage
   * - ``rtl/ingest``
     - 728
     - 100.0%
     - 300
     - 100.0%
   * - ``rtl/store``
     - 182
     - 100.0%
     - 74
     - 100.0%
   * - ``rtl/detect``
     - 779
     - 100.0%
     - 299
     - 100.0%
   * - ``rtl/match``
     - 733
     - 100.0%
     - 293
     - 99.3%
   * - ``rtl/fit``
     - 1,485
     - 98.5%
     - 647
     - 97.4%
   * - ``rtl/track``
     - 1,818
     - 99.5%
     - 655
     - 98.5%
   * - ``rtl/assign``
     - 453
     - 99.6%
     - 171
     - 99.4%
   * - ``rtl/perm``
     - 656
     - 99.4%
     - 264
     - 98.1%
   * - ``rtl/state``
     - 547
     - 99.6%
     - 196
     - 99.5%
   * - ``rtl/result``
     - 266
     - 100.0%
     - 112
     - 99.1%
   * - ``rtl/regs``
     - 476
     - 100.0%
     - 239
     - 100.0%
   * - ``rtl/common``
     - 249
     - 100.0%
     - 118
     - 100.0%
   * - ``rtl/top``
     - 20
     - 100.0%
     - 0
     - n/a
   * - Total
     - 8,392
     - 99.5%
     - 3,368
     - 98.9%

Both totals and every unit folder are above the threshold. The figures
merge the unit tests with the top-level tests, and every unit of the block
runs in the top-level rows. All 102 rows ran and none timed out. The run
took 88 minutes with ``JOBS=6`` on eight cores that also ran ``.ci/run``,
layouts and equivalence checks.

``summary.txt`` lists every uncovered line and arm. The larger gaps are
these:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Place
     - What no row reaches
   * - Saturation in ``pxt_fit_exp``, ``pxt_fit_rows`` and
       ``pxt_fit_scale``, and of ``vx`` and ``vy`` above +16 px² in
       ``pxt_fit_motion``
     - An argument, residual sum, scaled value or motion value past its
       fixed-point range
   * - The seed table of ``pxt_fit_rsqrt``
     - Its function runs only at elaboration, so no simulation counts it
   * - The floor of the PSF width code in ``pxt_fit_motion`` and
       ``pxt_fit_nbr``
     - A species width programmed below the smallest code
   * - ``pxt_track_shift.sv``, a job with no sites
     - The shift unit ending a job as soon as it starts, because every
       job that the track table sends it holds a site
   * - ``pxt_track_cost.sv``, ``build_full_q``
     - A finished cost row waiting in the build buffer for the output
       register, which the track bench cannot cause because it cannot hold
       the assigner's ready low
   * - ``pxt_result_events.sv``, the merge of a held reorder
     - A held reorder of the search that arrives already merged while the
       queue is full, because the result bench never drives the search's
       events and the top-level rows do not fill the queue then
   * - The ``default`` arm of the state machines of ``pxt_assign``,
       ``pxt_fitter``, ``pxt_perm``, ``pxt_perm_linear``,
       ``pxt_state``, ``pxt_track_issue`` and ``pxt_track_merge``, and the
       streak counters of ``pxt_perm`` at 15
     - Only an illegal state reaches them

The figures leave out the following, each for its reason:

* Macro models (``dv/macros``), bound checkers (``dv/checkers``) and
  testbench wrappers, because they are not part of the RTL.
* The macro choice functions of ``pxt_ram_sp`` and ``pxt_ram_1r1w`` and the
  pair tables of ``pxt_perm_exchange``, because they run only at
  elaboration and no simulation can count them.
* Functions with an early ``return`` (``ptr_next`` in ``pxt_fifo``, ``rsqrt_seed`` in ``pxt_rsqrt_pkg``,
  ``box_radius`` and ``box_recip`` in ``pxt_det_pkg``, ``limit_to`` in
  ``pxt_fit_solve``, ``hyp_before`` in ``pxt_perm_pkg``, ``sat_pos`` and
  ``sat_vel`` in ``pxt_track_pkg``). Verilator 5.052 places the
  counter of an arm after its ``return``, so a taken arm still reads zero.
  The saturation of ``sat_pos`` is driven by ``track.mutants``.

The script builds with ``-fno-life-post``. Without it, Verilator 5.052 drops
the shadow copy of a non-blocking write to an element of a public packed
array, and cocotb's runner makes every signal public. The insertion sorter
in ``pxt_track_sort`` then copies one ion into every place, and the track
and top-level tests fail on Verilator only.

The rows with a ``random_start`` word (``top.clean_random`` and
``fit.random_start``) run from a zero start instead of random flop values.
With Verilator's random initial values the reset net starts low without a
falling edge, so the flops behind the reset synchronizer would keep their
random state up to the first clock edge and the reset checkers would fail.
A row that cannot run on Verilator goes into ``CANNOT_RUN`` in
``dv/scripts/coverage.py`` with its reason and is then reported as such in
``summary.txt``. No row is there at present.

Not run in CI
-------------

The rows marked long run only under ``make test-long`` (see `Running the
tests`_). ``make coverage`` is not part of CI either, because its 88
minutes would take CI past an hour. It runs every row of the test lists,
the long rows included, so where ``make test`` and ``make test-long`` pass
it can fail only on a coverage figure, a cover point or a fault that shows
on Verilator alone. The gate-level runs and the layouts are described in
:doc:`synthesis`. ``make gate-sim`` also runs the rotating-mode row
``gate.top.rotate`` of ``dv/top/gate.list`` (``rotating_chain_64x16``).

The studies are not part of CI either. ``make accuracy`` runs the fitter's
accuracy test on 6,055 ions, ``make fit-study`` compares the fitter's round
schemes with a joint least-squares fit in float64, and ``make state-study``
measures the discrimination targets of :doc:`state` on 60 synthetic readout
sequences with the reference model alone, writing its results to
``state_study`` in the build folder. CI runs smaller parts of them:
``fit.accuracy_ci`` on about 900 ions, and ``dv/model/test_state_study.py``
on eight sequences, which checks the study's mechanics and that the float64
levels agree with the exact ones but does not judge the misclassification
targets.

``make motion-study`` chooses the width rounds' step rule and measures the
micromotion accuracy and alarm in float64 on the model alone, writing its
results to ``motion_study`` in the build folder, and
``dv/model/test_motion_study.py`` runs a small part of it in CI.
``make accuracy`` also measures the motion estimates of its ions against
the float64 width rounds, and ``fit.accuracy_ci`` does so on its subset.

``make rotate-study`` measures the targets of rotating mode on 1,400 synthetic
crystal sequences with the reference model alone, writing its figures and
misses to ``rotate_study`` in the build folder (see :doc:`tracking`, Rotation
study). It compares the model's angle with two float64 versions of the
algorithm (``dv/model/rot_float.py``), one fed the model's own state in every
frame and one running free, and counts every silent relabelling of a track.
``dv/model/test_rotate_study.py`` runs a small part of it in CI: the sequences
against their plan, the measures on planted cases and four short sequences
from end to end. It judges no target. In CI,
``dv/model/test_rot_model.py`` checks the model's rotating mode in four
ways:

* its sine, cosine and angle against the math library to within one LSB,
  and its magnitude to within a relative 10^-6 from 2^29 up
* hand-worked frames for each step and rule of rotating mode
* the float64 checker on random discs
* the bench model of the track unit compared with the model

Both are among the 251 tests that ``make run-model`` collects.
