Fitter
======

The fitter refines every ion that the matcher accepts. It fits a 2D Gaussian
of the species' known width to the ion's window, for position, amplitude and
background, by Gauss-Newton steps. Before each step it subtracts the models
of the ion's neighbours, so close pairs and chains are fitted together. A
frame is fitted in 1 to 4 rounds over all of its ions, and each round uses
only the results of the round before, so the result does not depend on
pipeline timing. Every ion whose light reaches the window is subtracted,
however many there are. Positions leave the fitter as unsigned Q10.8
frame-window coordinates with converged and clipped flags. After the
position rounds, up to two width rounds can fit each ion's squared widths
along x and y, and the ion beat then carries its micromotion estimate.

The fitter holds two frames. While one frame is fitted, the windows of the
next one fill the other half of the window buffer, so the matcher is not
held up by the rounds.

Ports
-----

The unit is ``pxt_fitter``. All ports are in the ``clk`` domain and the
types come from ``pxt_pkg``. ``rst_n`` is the active-low asynchronous reset.

.. list-table::
   :header-rows: 1
   :widths: 32 8 22 38

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``match_fit_valid``, ``match_fit_ready``
     - in, out
     - ``logic``
     - Fit-window handshake. Ready does not depend on valid.
   * - ``match_fit_beat``
     - in
     - ``pxt_fit_beat_t``
     - SOF beat, one beat per window row of each ion, EOF beat
   * - ``regs_fit_live``
     - in
     - ``pxt_live_t``
     - ``converge_threshold`` (``FIT_CONVERGE``) and the fields of
       ``motion`` that the fitter uses (``MOTION_CTRL``, ``MOTION_BASE``,
       ``MOTION_CONVERGE``) are sampled when a frame's fit starts
   * - ``fit_track_valid``, ``fit_track_ready``
     - out, in
     - ``logic``
     - Ion stream handshake. Valid and the beat hold until ready.
   * - ``fit_track_beat``
     - out
     - ``pxt_ion_beat_t``
     - SOF beat, one beat per fitted ion, EOF beat

The PSF widths (``ctx.cfg.psf_width``) and the number of rounds
(``ctx.cfg.fit_iters``) come from the frame's context on its SOF beat, never
from the live registers.

Operation
---------

A frame arrives as the matcher sends it: a SOF beat, then ``k`` row beats for
each ion, where ``k`` is the window size of the ion's species (5, 7 or 9),
then an EOF beat. The fitter writes the rows and the ion fields into the
half of the window buffer that is filling. When the EOF beat is taken, the
half is full and the frame waits for the fit engine, and filling moves to
the other half. That half takes beats once its own frame has sent its EOF
beat.

The fit engine takes the full halves in frame order. For a frame of ``N``
ions it

1. samples ``converge_threshold`` and the micromotion registers,
2. runs ``R = ctx.cfg.fit_iters`` rounds (``fit_iters`` of 0 is used as 1
   and values above 4 as 4),
3. runs ``W`` width rounds over the ions whose species has the estimator on
   (see `Width rounds`_),
4. sends the SOF beat, one beat per ion in arrival order and the EOF beat.

A frame without ions gives the SOF and EOF beats at once. The SOF beat and
the ion beats carry the context of the frame's SOF beat. The EOF beat carries
the context received on the frame's EOF beat unchanged. The fitter never sets
``status.crowded`` or the ``crowded`` flag of an ion, and both are reserved.

Window geometry
~~~~~~~~~~~~~~~

An ion with window centre ``(cx, cy)`` (the matcher's integer ``x``, ``y``)
and window size ``k`` has ``h = k div 2``. Pixel ``c`` of row beat ``r`` lies
at frame-window coordinates

.. code-block:: text

   X(c) = cx - h + c        Y(r) = cy - h + r        c, r = 0 .. k-1

Pixel centres sit at integer coordinates. The pixel value is ``p = pix / 16``
photoelectrons (signed Q12.4) and its weight is ``w = valid`` (0 or 1), so
pixels outside the frame window and flagged pixels take no part in the fit.

Model
~~~~~

The PSF width of species ``s`` is ``sigma_s = max(psf_width[s], 8) / 16``
pixels, so widths below 0.5 pixel are used as 0.5. With
``g(u) = exp(-u^2 / 2)``, the model of ion ``j`` at pixel ``(X, Y)`` is

.. code-block:: text

   G_j(X, Y) = g((X - x_j) / sigma_j) * g((Y - y_j) / sigma_j)
   m_j(X, Y) = A_j * G_j(X, Y) + B_j

with position ``(x_j, y_j)`` in pixels, peak amplitude ``A_j`` and background
``B_j`` in photoelectrons, and ``sigma_j`` the width of the ion's species.

Initial estimates
~~~~~~~~~~~~~~~~~

Round 0 is the initial estimate: ``x = cx``, ``y = cy``,
``A = clamp(amplitude / 16, 1, A_max)`` and ``B = background / 16``, from
the ion fields, with ``A_max = 8191 + 63/64`` and ``B_max = 2047 + 63/64``. An ion
whose centre pixel is flagged (amplitude 0) therefore starts at ``A = 1``.

Neighbours
~~~~~~~~~~

Ion ``j`` is a neighbour of ion ``i`` (``j != i``) when its initial position
lies within three widths of ``j``'s own species of the window box of ``i``.
With ``h_i`` the half size of ``i``'s window, the distances from ``j``'s
centre to the box are

.. code-block:: text

   dx = max(|cx_i - cx_j| - h_i, 0)        dy = max(|cy_i - cy_j| - h_i, 0)

and ``j`` qualifies when

.. code-block:: text

   256 * (dx^2 + dy^2) <= 9 * max(psf_width[s_j], 8)^2

A rule measured from ``i``'s centre instead misses ions whose peaks lie
inside the window. On a chain at three-width spacing of width 1.2 with 9x9
windows, ions 4 pixels away then stay unsubtracted and the position error is
about ten times that of an isolated ion.

The test is exact integer arithmetic on the initial positions, so the
neighbours of an ion are the same in every round. Every qualifying ion is a
neighbour, up to all 63 other ions of a frame, and they are taken in
arrival order. The relation need not be symmetric when species widths or
window sizes differ.

Rounds
~~~~~~

Round ``r`` (1 to ``R``) computes new parameters ``theta_i(r)`` for every
ion ``i`` from ``theta(r-1)`` of the ion and its neighbours. No ion uses a
result of its own round, so the result does not depend on the order in which
the pipeline takes the ions.

1. Subtract the neighbour models at their round ``r-1`` parameters, without
   their backgrounds, and form the residual of the ion's own model at
   ``theta_i(r-1) = (x, y, A, B)``, with ``G = G_i(X, Y)``:

   .. code-block:: text

      e = sat(p(X, Y) - sum over neighbours j of A_j(r-1) * G_j(X, Y) - (A * G + B))

   ``sat`` limits the residual to the signed Q15.8 range,
   ``[-32768, 32768 - 2^-8]`` photoelectrons. Only neighbour models far
   above the pixel values reach the limit (six neighbours near ``A_max``
   over one pixel, for example).

2. Form the Jacobian of the ion's own model, with
   ``ux = (X - x) / sigma_i`` and ``uy = (Y - y) / sigma_i``:

   .. code-block:: text

      J = ( A * G * ux / sigma_i,  A * G * uy / sigma_i,  G,  1 )

3. Accumulate the normal equations over the window, in the order
   ``(x, y, A, B)``:

   .. code-block:: text

      H = sum of w * J^T * J        b = sum of w * J^T * e

   The four sums of ``b``, taken without the factor ``A / sigma_i`` of the
   position terms, are accumulated window row by window row and saturate at
   the signed Q20.11 range, ``[-2^20, 2^20 - 2^-11]``, after every row. Only
   saturated residuals over most of a wide window reach that limit.

4. Solve ``H d = b`` by ``H = L D L^T`` (``L`` unit lower triangular) in
   the order ``x, y, A, B``. The system is singular when a pivot
   ``D[k] <= 2^-12 * H[k][k]`` for any ``k`` (this includes
   ``H[k][k] = 0``). It is also singular when ``H[2][2]``, the sum of
   ``w * G^2``, is below 1/16. Such a window sees only the far tail of the
   ion's own model (most of the core flagged, for example), and its shape
   sums have too few significant bits in Q8.24 for the pivot test.

5. Damp. The step is ``s = d`` in round 1 and for an ion without
   neighbours. From round 2 on, an ion with at least one neighbour takes
   half the step, ``s = d / 2``, in all four parameters. The halving is
   exact (a shift of the solver's result).

6. Update. When the system is singular, ``theta_i(r) = theta_i(r-1)``.
   Otherwise, with ``W`` and ``H`` the frame window size:

   .. code-block:: text

      sx = clamp(s[0], -1, 1)            sy = clamp(s[1], -1, 1)
      x(r) = clamp(x + sx, 0, W - 1)      y(r) = clamp(y + sy, 0, H - 1)
      A(r) = clamp(A + s[2], 1, A_max)    B(r) = clamp(B + s[3], -2048, B_max)

   The amplitude and background steps are not clipped, only their results.

Full steps in every round (Jacobi rounds) oscillate on strongly coupled
chains. At 1.5 to 2 widths a neighbour's model moves as far as the ion's own
estimate in the same round, and the error after four rounds was larger than
after one. Halving the step of coupled ions from round 2 on damps that
oscillation, while an isolated ion, which has nothing to oscillate against,
keeps its full Gauss-Newton step.

The choice rests on the float64 study of `Round scheme study`_.

Flags and output
~~~~~~~~~~~~~~~~

The flags describe the last round ``R`` of the ion. ``T`` is
``converge_threshold / 256`` pixels.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Flag
     - Set when
   * - ``converged``
     - The last round was not singular and ``|s[0]| < T`` and ``|s[1]| < T``
       (damped steps before the clip). With ``T = 0`` it is never set. The
       position steps are held to 32 pixels before the test, and a step held
       at that limit never counts as converged, so a threshold of 32 pixels
       or more still clears the flag on a step that large.
   * - ``clipped``
     - The last round was not singular and ``|s[0]| > 1`` or ``|s[1]| > 1``,
       or ``x + sx`` or ``y + sy`` lay outside the frame window and was
       clamped
   * - ``crowded``
     - Never (reserved)
   * - ``unfitted``
     - Never

A singular last round therefore reports the previous round's position with
``converged`` and ``clipped`` clear. The ion beat carries
``x = floor(256 * x(R) + 1/2)`` and the same for ``y`` (unsigned Q10.8, at
most ``(W - 1) * 256``), and ``species``, ``scores``, ``best_score`` and
``margin`` as received.

Width rounds
------------

The width rounds estimate each ion's micromotion. An ion driven with
amplitude ``a`` along a direction ``u`` is smeared over the exposure into the
PSF convolved with an arcsine distribution along ``u``, whose variance is
``a^2 / 2``, so the image's second-moment matrix grows by
``(a^2 / 2) u u^T``. The fitter measures that growth along the window axes
by fitting one squared width per axis. The estimate is a model fit, so a
clipped window or a flagged pixel costs precision but adds no bias. A
diagonal motion shows in both axes, and its sign is not measured.

The fitter samples ``MOTION_CTRL``, ``MOTION_BASE`` and ``MOTION_CONVERGE``
(``regs_fit_live.motion``) with ``converge_threshold`` when it starts a
frame. The estimator is on for species ``s`` when ``W = ROUNDS`` is 1 or 2
and ``ENABLE[s]`` is set. ``ROUNDS`` of 3, which the register refuses, is
used as 2. After the ``R`` position rounds the fitter runs ``W`` width
rounds over the ions whose species has the estimator on, in arrival order.
The other ions skip them and take no pipeline time in them. A frame with no
such ion runs no width round.

Width round ``w`` (1 to ``W``) takes one Gauss-Newton step on
``theta = (sx, sy, A, B)``, where ``sx`` and ``sy`` are the squared widths
along x and y in px², with ``x`` and ``y`` held at their round ``R``
values. Round ``w`` uses only the results of round ``w - 1``, where round 0
of the width rounds is position round ``R`` with ``sx = sy = sigma_i^2``:

1. Subtract the neighbours (the same lists as the position rounds) at
   their parameters after round ``w - 1``: position of round ``R``,
   amplitude of their latest round, and widths ``sx_j``, ``sy_j`` of width
   round ``w - 1`` when their species has the estimator on, otherwise
   ``sigma_j^2`` on both axes. The model of ion ``j`` is

   .. code-block:: text

      G_j(X, Y) = exp(-(X - x_j)^2 / (2 sx_j)) * exp(-(Y - y_j)^2 / (2 sy_j))

   and the residual ``e`` is formed as in `Rounds`_, with the ion's own
   model at its round ``w - 1`` parameters.

2. The Jacobian of the ion's own model, with ``dx = X - x`` and
   ``dy = Y - y``, is

   .. code-block:: text

      J = ( A * G * dx^2 / (2 * sx^2),  A * G * dy^2 / (2 * sy^2),  G,  1 )

3. ``H`` and ``b`` are accumulated over the window as in `Rounds`_ and
   solved by the same LDL-transpose solver, under the same rule of one
   system every five cycles. The singular test is the one of `Rounds`_.

4. The step is not damped: ``s = d``. When the system is singular,
   ``theta(w) = theta(w - 1)``. Otherwise

   .. code-block:: text

      cx = clamp(s[0], -C, C)                  cy = clamp(s[1], -C, C)
      sx(w) = clamp(sx + cx, L_i, U_i)         sy(w) = clamp(sy + cy, L_i, U_i)
      A(w) = clamp(A + s[2], 1, A_max)         B(w) = clamp(B + s[3], -2048, B_max)

   with the step clip ``C = 2`` px² and the band ``L_i = sigma_i^2 / 2``,
   ``U_i = sigma_i^2 + 5/2`` px². Positions are never changed.

The band holds the largest motion that the estimator must report. A
Gaussian fitted to a smeared image reads more than ``a^2 / 2``: at width
1.2 and ``a = 1.5`` it reads 1.44 px² without noise, so the upper end lies
2.5 px² above ``sigma^2``. The step clip, the band and the absence of
damping rest on the float64 study of `Micromotion study`_.

Per ion the fitter reports, with ``b_s = MOTION_BASE[s] / 4096`` px²:

.. code-block:: text

   vx = clamp(floor(512 * (sx(W) - b_s) + 1/2), -8192, 8191) / 512
   vy = clamp(floor(512 * (sy(W) - b_s) + 1/2), -8192, 8191) / 512

that is signed Q5.9 px² (``pxt_motion_est_t``, field ``motion`` of the ion
beat). Software calibrates ``b_s`` from still ions, so that it also takes
up a programmed width that differs from the true one (a still ion of width
2.03 programmed as 2.0 reads 0.24 px² above ``sigma^2``) and the pixel
integration of the camera. A baseline of 0 reports the squared widths.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Flag
     - Set when
   * - ``estimated``
     - The estimator is on for the ion's species. When it is clear, ``vx``,
       ``vy`` and every other motion flag are 0.
   * - ``converged``
     - The last width round was not singular and ``|s[0]| < T_w`` and
       ``|s[1]| < T_w``, with ``T_w = MOTION_CONVERGE / 4096`` px². It is
       information only, and the track table does not use it.
   * - ``clipped``
     - In any width round of the ion, not singular, ``|s[0]| > C`` or
       ``|s[1]| > C``, or ``sx + cx`` or ``sy + cy`` lay outside the band
       and was clamped
   * - ``singular``
     - Any width round of the ion was singular
   * - ``saturated``
     - A pixel of the ion's window that lies inside the frame window is
       invalid. The matcher marks only flagged pixels (codes 0x7FFF and
       0x8000) invalid there.

The position, position flags, species and scores of the ion beat do not
depend on ``W``. The width rounds of a frame cost what position rounds cost
for the ions that they take: with every ion estimated, a frame of ``R``
position and ``W`` width rounds takes ``T_1 + ... + T_{R+W} + N + 6``
cycles (see `Timing`_).

Aborts, backpressure and reset
------------------------------

An EOF beat with ``status.aborted`` set ends the frame at once. Its ions are
dropped without a fit, and the fit engine sends only the SOF beat and the EOF
beat, whose context is the one received. The next frame starts normally.

``fit_track_ready`` can be held low for any time. The fit engine then waits
with the beat on offer, the other half keeps filling, and once both halves
are full ``match_fit_ready`` is low until a frame has sent its EOF beat.
Backpressure changes no result.

The fitter expects at most 64 ions a frame. Row beats of a 65th or later ion
are taken and ignored. A reset discards both halves and the frame being
fitted, and no beat is accepted while ``rst_n`` is low or in the first cycle
after it rises.

Formats and accuracy
--------------------

The fit runs in fixed point. The formats below are those of the hardware.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Quantity
     - Format
     - Notes
   * - Position ``x``, ``y``
     - signed Q11.14
     - Clamped to the window after every round
   * - Amplitude ``A``
     - unsigned Q13.6
     - 1 to ``A_max`` photoelectrons
   * - Background ``B``
     - signed Q12.6
     - -2048 to ``B_max`` photoelectrons
   * - ``1 / sigma``
     - unsigned Q2.16
     - Constant table indexed by the width code
   * - Squared widths ``sx``, ``sy``
     - unsigned Q9.14
     - px², clamped to the band after every width round. ``sigma^2`` is
       exact in this format.
   * - Inverse width ``1 / sqrt(s)`` of an axis
     - unsigned Q2.16
     - The ``1 / sigma`` table for ``sigma^2``, else a reciprocal square
       root of the squared width. It takes a seed from a table of 192
       steps of 1/64 in the mantissa and one Newton-Raphson step, which
       leaves a relative error below ``4e-5`` before the rounding.
   * - Ratio ``r = 2^k / s`` of an axis
     - unsigned Q2.16
     - In [1.9, 3.8] before rounding (at most 3.8 + 2^-13 after it), the
       square of the Newton-Raphson result times 2, 4 or 8
   * - Width factor ``w = t r``
     - signed Q9.14
     - Takes the place of ``u`` in the own model's factors of a width round
   * - ``u`` (offset over width)
     - signed Q4.14
     - ``g`` is 0 for ``|u| >= 6``
   * - ``g(u)``
     - unsigned Q1.17
     - Table of ``exp(-t)`` at ``t = n/32``, ``n = 0..575``, linearly
       interpolated in ``t = u^2 / 2``
   * - Amplitude times column factor
     - unsigned Q13.10
     - Neighbour store, one value per neighbour and window column
   * - Model, residual
     - signed Q15.8
     - Photoelectrons, saturated. The models of a row are summed exactly
       before the residual is formed
   * - Normal equations
     - 32-bit accumulators
     - Shape sums Q8.24, residual sums Q20.11
   * - Solver
     - signed, 24 fraction bits
     - Rows and columns scaled by powers of two so that every diagonal
       entry lies in [0.25, 1), the right-hand side by one power of two so
       that its largest entry lies in [0.5, 1). Matrix and ``L`` in 32
       bits, solution in 40 bits.
   * - Micromotion estimate ``vx``, ``vy``
     - signed Q5.9
     - px², rounded from ``sx - b_s`` and saturated

The fixed point may differ from float64 arithmetic of the algorithm above
only in these ways:

- ``g`` is the interpolated table rather than the exact exponential. The
  interpolation error is at most ``(1/32)^2 / 8``, about ``1.2e-4`` of the
  peak, and the table entries are rounded to ``2^-18``.
- ``1 / sigma``, ``u``, the models, the sums and the solver are rounded to
  the formats above.
- Results are rounded to the parameter formats before the next round.
- The inverse widths of width round 2 come from the reciprocal square root
  above, so the model that round subtracts has the squared width ``s``
  within a relative ``8e-5``.

Every product that forms ``u``, the factors of ``g``, the models and the
normal equations is rounded to nearest with ties away from zero, so a
product and its negation round to opposite values. A window that is
symmetric about the ion then gives position sums and cross terms of exactly
zero, as in float64. This matters for an ion at ``A = 1`` with a large
amplitude step, whose position step would otherwise grow from the rounding
of those sums to several hundredths of a pixel.

The error budget below is an estimate for one coordinate, against the same
fit in float64, on the specification's frames (width 1.2 to 2.0, 500 to
5,000 photons).

.. list-table::
   :header-rows: 1
   :widths: 50 25

   * - Source
     - Estimate (pixels)
   * - Exponential table, through the step
     - 0.002
   * - Rounding of ``u``, models and sums
     - 0.0005
   * - Solver rounding
     - 0.0005
   * - Output rounding to Q10.8
     - 0.002
   * - Total, against the 1/64 (0.0156) limit
     - 0.005

On 961 ions, a third in grids of isolated ions over the widths, photon
counts and backgrounds and the rest in 64-ion crystals at two and three
widths, ``make test-fit.accuracy_ci`` measured every coordinate within 1/64
pixel of the float64 model, and an RMS error against the true positions
0.9999 (x) and 0.9998 (y) times the model's. The largest difference was
0.0020 pixel in the grids and 0.0021 pixel in the crystals at three widths.
In the crystals at two widths it was 0.0152 pixel, on an ion with 24
neighbours whose amplitude fell to its minimum in round 1. Such an ion's
position step is divided by its amplitude, so the rounding of its sums
weighs far more than the estimate below allows for.

The width rounds must give ``vx`` and ``vy`` within 1/64 px² of the same
fit in float64 for at least 99.9 % of estimated ions. The figures of
``make test-fit.motion`` are in `Verification`_.

The singular test, ``converged`` and ``clipped`` compare fixed-point values
with their limits. They can differ from a float64 model only where the
model's compared quantity lies within 2^-10 of its limit (a factor of 2 for
the pivot ratio). The neighbour lists are exact.

Round scheme study
------------------

``make fit-study`` fits scenes in float64 with each candidate round scheme
and with ``scipy.optimize.least_squares`` over all ions of a scene at once
(one shared background, every pixel of the windows, started at the true
parameters). It runs in under ten minutes on two cores, writes its figures
to ``fit_study/`` in the build folder and fails when the damped scheme
misses the requirement stated below.

The scenes are chains of 12 ions and triangular crystals of 5 x 4 ions at
1.5 to 4 widths spacing, each ion moved by up to 0.2 pixel and the scene by
a random fraction of a pixel, at widths 1.2 and 2.0 and
with 9x9 windows. Every ion has 500 to 5,000 photons (log-uniform) and every
frame a Poisson background of 2 to 20 photons per pixel. The initial
estimates stand in for the matcher as in the fitter's testbench. The window
centre is the rounded true position, the background is the true one with a
normal scatter of 10 % plus half a photon, and the amplitude is the centre
pixel less that background. Every neighbour that `Neighbours`_ qualifies is
subtracted. Each scene has
100 frames, and the figures are the RMS position error per coordinate
against the truth with its standard error.

The schemes differ only in how a round uses its steps.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Scheme
     - Round
   * - Damped
     - As in `Rounds`_, with half steps for coupled ions from round 2 on
   * - Full-step Jacobi
     - Full steps in every round
   * - Half step
     - Half steps for every ion in every round. Halving from round 2 on for
       every ion is the damped scheme on these scenes, because every ion has
       a neighbour.
   * - Gauss-Seidel
     - The neighbour graph, made symmetric, is coloured greedily, and the
       colours are fitted in turn with full steps, each from the newest
       parameters of the others
   * - Quarter step, falling step
     - Like the damped scheme, with quarter steps, or with steps of 1/2,
       1/4 and 1/8 in rounds 2 to 4
   * - Dense held
     - The damped scheme, with ions of more than eight neighbours held at
       their round-1 parameters

A scheme meets the requirement on a scene when the RMS error after rounds 2,
3 and 4 exceeds that after round 1 by at most two standard errors of the
difference, paired by frame. Spacings below two widths are listed but not
judged. The table gives the damped scheme round by round, the joint fit and
the other schemes where they judge a scene otherwise.

.. list-table::
   :header-rows: 1
   :widths: 16 11 11 11 11 11 9 20

   * - Scene
     - Round 1
     - Round 2
     - Round 3
     - Round 4
     - Joint fit
     - Damped
     - Other schemes
   * - chain 1.5 w, sigma 1.2
     - 0.368 ± 0.008
     - 0.528 ± 0.007
     - 0.452 ± 0.009
     - 0.435 ± 0.008
     - 0.632 ± 0.020
     - not judged
     - same
   * - chain 1.5 w, sigma 2
     - 0.487 ± 0.008
     - 0.379 ± 0.013
     - 0.314 ± 0.011
     - 0.297 ± 0.010
     - 1.120 ± 0.044
     - not judged
     - same
   * - chain 2 w, sigma 1.2
     - 0.244 ± 0.005
     - 0.237 ± 0.007
     - 0.186 ± 0.005
     - 0.174 ± 0.004
     - 0.453 ± 0.020
     - meets
     - Full-step Jacobi misses
   * - chain 2 w, sigma 2
     - 0.353 ± 0.008
     - 0.279 ± 0.007
     - 0.259 ± 0.006
     - 0.254 ± 0.006
     - 0.687 ± 0.028
     - meets
     - Half step misses
   * - chain 2.5 w, sigma 1.2
     - 0.266 ± 0.008
     - 0.234 ± 0.009
     - 0.215 ± 0.008
     - 0.207 ± 0.007
     - 0.168 ± 0.007
     - meets
     - same
   * - chain 2.5 w, sigma 2
     - 0.318 ± 0.007
     - 0.248 ± 0.007
     - 0.236 ± 0.007
     - 0.232 ± 0.007
     - 0.260 ± 0.026
     - meets
     - same
   * - chain 3 w, sigma 1.2
     - 0.215 ± 0.006
     - 0.133 ± 0.004
     - 0.119 ± 0.004
     - 0.112 ± 0.004
     - 0.088 ± 0.003
     - meets
     - same
   * - chain 3 w, sigma 2
     - 0.275 ± 0.008
     - 0.208 ± 0.007
     - 0.186 ± 0.006
     - 0.174 ± 0.006
     - 0.146 ± 0.004
     - meets
     - same
   * - chain 4 w, sigma 1.2
     - 0.108 ± 0.003
     - 0.075 ± 0.002
     - 0.066 ± 0.002
     - 0.062 ± 0.001
     - 0.060 ± 0.001
     - meets
     - same
   * - chain 4 w, sigma 2
     - 0.143 ± 0.004
     - 0.117 ± 0.003
     - 0.110 ± 0.003
     - 0.107 ± 0.003
     - 0.107 ± 0.003
     - meets
     - same
   * - 2D 1.5 w, sigma 1.2
     - 0.943 ± 0.005
     - 0.510 ± 0.008
     - 0.867 ± 0.009
     - 0.853 ± 0.011
     - 0.694 ± 0.013
     - not judged
     - same
   * - 2D 1.5 w, sigma 2
     - 0.981 ± 0.004
     - 0.620 ± 0.013
     - 0.851 ± 0.009
     - 0.762 ± 0.012
     - 1.472 ± 0.041
     - not judged
     - same
   * - 2D 2 w, sigma 1.2
     - 0.655 ± 0.004
     - 0.502 ± 0.007
     - 0.493 ± 0.010
     - 0.526 ± 0.013
     - 0.540 ± 0.014
     - meets
     - Full-step Jacobi misses, gauss-seidel misses
   * - 2D 2 w, sigma 2
     - 0.775 ± 0.006
     - 0.698 ± 0.008
     - 0.616 ± 0.009
     - 0.577 ± 0.010
     - 0.940 ± 0.027
     - meets
     - Half step misses, gauss-seidel misses, dense held misses
   * - 2D 2.5 w, sigma 1.2
     - 0.362 ± 0.004
     - 0.294 ± 0.004
     - 0.259 ± 0.005
     - 0.252 ± 0.005
     - 0.208 ± 0.006
     - meets
     - Full-step Jacobi misses
   * - 2D 2.5 w, sigma 2
     - 0.452 ± 0.005
     - 0.342 ± 0.005
     - 0.307 ± 0.005
     - 0.286 ± 0.005
     - 0.355 ± 0.011
     - meets
     - Half step misses
   * - 2D 3 w, sigma 1.2
     - 0.290 ± 0.006
     - 0.213 ± 0.006
     - 0.199 ± 0.006
     - 0.194 ± 0.005
     - 0.122 ± 0.003
     - meets
     - Full-step Jacobi misses
   * - 2D 3 w, sigma 2
     - 0.347 ± 0.007
     - 0.243 ± 0.006
     - 0.213 ± 0.006
     - 0.201 ± 0.006
     - 0.175 ± 0.004
     - meets
     - same
   * - 2D 4 w, sigma 1.2
     - 0.145 ± 0.004
     - 0.098 ± 0.003
     - 0.085 ± 0.002
     - 0.081 ± 0.002
     - 0.069 ± 0.001
     - meets
     - same
   * - 2D 4 w, sigma 2
     - 0.177 ± 0.004
     - 0.134 ± 0.003
     - 0.121 ± 0.002
     - 0.117 ± 0.002
     - 0.113 ± 0.002
     - meets
     - same

The damped scheme meets the requirement on every chain and every crystal
from 2 widths up, and so do the quarter and falling steps. Full steps miss
on the chain at 2 widths and width 1.2 and on the crystals from 2 to 3
widths at width 1.2, where the error grows from round 1 to round 4. Half
steps in every round miss at width 2.0, and Gauss-Seidel misses on the
crystals at 2 widths. The damped scheme is kept, because it meets on every
judged scene and needs no change of the round control. With every neighbour subtracted, the crystal at 3 widths and width
1.2, which missed while ions with more than six neighbours were held, now
falls from 0.290 to 0.194 pixel over four rounds.

A larger crystal of 8 x 8 ions at 2 widths and width 2.0 (the script of
``make fit-study`` with ``--crystal 8x8``) is missed by every scheme
studied: the damped scheme goes from 0.681 to 0.847 pixel over four
rounds, and holding ions with more than eight neighbours from 0.681 to
0.688. The
separate fits head for a poor joint optimum there (the joint fit gives
1.171 pixel), so the rounds do not oscillate but drift. :doc:`known_issues`
lists it.

On the densest scenes the joint fit lies above the separate fits. Its least
squares solution is poorly determined along a dense chain, while four
rounds from the integer centres, with the step clip, stay close to the
start. It is a floor only from about 3 widths up.

Micromotion study
-----------------

``make motion-study`` fits synthetic frames with moving ions in float64. It
chooses the step clip, the band and the damping of `Width rounds`_ for one
and for two width rounds, compares the RMS errors of ``vx`` and ``vy`` with
those of a least-squares width fit, and measures the track table's alarm on
moving and still ions (see :doc:`tracking`, Micromotion averages). It takes
five to seven minutes on two processes of the shared machine, writes its
figures to ``motion_study/`` in the build folder and fails when a target
below is missed. Two runs gave the same figures.
``dv/model/test_motion_study.py`` runs a small subset in CI.

Test frames with micromotion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model's frames, the fitter testbench and the top-level tests render
every ion with ``frames.ion_fractions``. The PSF is a Gaussian integrated
over each pixel (pixel ``(px, py)`` covers ``px - 1/2`` to ``px + 1/2``),
so a still ion's image has the variance ``sigma^2 + 1/12`` per axis. An ion
with micromotion of amplitude ``a`` along the direction ``theta`` (from the
x axis towards +y) is the average of that image over 32 evenly spaced
phases of ``a sin(phi)``. The 32 samples give the arcsine distribution's
variance ``a^2 / 2`` exactly, so the true growth of the squared widths is

.. code-block:: text

   vx_true = (a^2 / 2) cos^2(theta)        vy_true = (a^2 / 2) sin^2(theta)

(``frames.motion_truth``). Photons and background are Poisson at fixed
seeds. The pixel integration and any difference between the programmed and
the true width are taken up by the baseline, which the study calibrates on
still ions as software does.

Scenes and reference
~~~~~~~~~~~~~~~~~~~~

The accuracy scenes are rows of eight ions with 9x9 windows at widths 1.2,
1.4, 1.6, 1.8 and 2.0, drawn by the fitter testbench's scene generator. The
ions are isolated (14 pixels apart, so none has a neighbour) or form chains
at 3 or 4 widths spacing. Every ion moves with an amplitude uniform in 0 to
1.5 pixel along a direction uniform in 0 to 180 degrees and has 2,000 to
5,000 photons (log-uniform), and every frame has a background of 2 to 20
photons per pixel. Four position rounds precede the width rounds. Each of
the 15 groups (geometry and width) has 40 frames, 320 ions. Every
estimator's baseline is the mean squared width that it reads on 64 still
isolated ions of the same width.

The reference is the least-squares width fit of each window at the held
position, with the neighbours subtracted at their own fitted parameters.
It is the fixed point of the width rounds without step clip, band or round
limit, reached with 60 rounds of half steps, and the model checks compare
it with SciPy. On chains at 3 widths that fixed point is poorly determined,
because a window holds the core of its neighbours and their widths trade
against the ion's own. Most of those fits still move by more than
10^-4 px² in round 60 (by up to 0.09 px²), and their RMS errors lie above
those of two rounds, so the comparison is weak there.

Step rule
~~~~~~~~~

The candidates are every combination of a step clip ``C`` of 1, 2 or 4
px², a band top of ``sigma^2`` plus 2, 2.5 or 3.5 px² and, for two rounds,
no damping, half the step in round 2 for ions with a neighbour, or half the
step in round 2 for every ion. The band bottom is ``sigma^2 / 2``. A rule
meets the accuracy target in a group when the RMS errors of ``vx`` and
``vy`` are each at most 1.05 times the reference's. The band must hold 1.5
px² plus three standard deviations of the reference estimate above
``sigma^2`` at width 1.2, which is 1.81 px², so every band top studied
qualifies.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Rule
     - Groups met
     - Worst ratio
     - Estimates clipped (of 4,800)
   * - W = 1, ``C = 1``
     - 12 of 15
     - 1.385
     - 236
   * - W = 1, ``C = 2`` or 4
     - 12 of 15
     - 1.434
     - 0 to 2
   * - W = 2, ``C = 1``, no damping
     - 13 of 15
     - 1.135
     - 236
   * - W = 2, ``C = 2`` or 4, no damping
     - 14 of 15
     - 1.087
     - 0 to 5
   * - W = 2, half step for coupled ions
     - 12 or 13 of 15
     - 1.099 to 1.104
     - 0 to 236
   * - W = 2, half step for every ion
     - 13 of 15
     - 1.102 to 1.107
     - 0 to 236

The band top changes no error, because two rounds from ``sigma^2`` seldom
reach it. The study keeps the specification's rule for one and for two
rounds: no damping, ``C = 2`` and the band ``[sigma^2 / 2, sigma^2 +
5/2]``. A clip of 1 px² flags about one estimate in twenty as clipped, and
the track table leaves such estimates out of its average. Damping costs a
group, because the second Gauss-Newton step from ``sigma^2`` still falls
short of the fixed point. A band top of ``sigma^2 + 2`` would also hold the
1.81 px², but it clips 5 estimates where the specification's clips 2.

Accuracy
~~~~~~~~

With the chosen rule, ``make motion-study`` measured these RMS errors in
px². The ratio is the larger of the two axes' ratios to the reference.

.. list-table::
   :header-rows: 1
   :widths: 22 18 18 10 18 10

   * - Group
     - Reference vx, vy
     - W = 1 vx, vy
     - Ratio
     - W = 2 vx, vy
     - Ratio
   * - isolated, 1.2
     - 0.112, 0.098
     - 0.094, 0.083
     - 0.842
     - 0.118, 0.102
     - 1.048
   * - isolated, 1.4
     - 0.134, 0.127
     - 0.118, 0.117
     - 0.921
     - 0.137, 0.129
     - 1.019
   * - isolated, 1.6
     - 0.189, 0.198
     - 0.172, 0.182
     - 0.921
     - 0.189, 0.198
     - 1.004
   * - isolated, 1.8
     - 0.261, 0.251
     - 0.245, 0.234
     - 0.938
     - 0.261, 0.251
     - 1.002
   * - isolated, 2.0
     - 0.375, 0.356
     - 0.351, 0.328
     - 0.938
     - 0.374, 0.355
     - 0.998
   * - chain 3 w, 1.2
     - 0.286, 0.101
     - 0.220, 0.095
     - 0.943
     - 0.207, 0.095
     - 0.941
   * - chain 3 w, 1.4
     - 0.296, 0.156
     - 0.230, 0.157
     - 1.007
     - 0.214, 0.149
     - 0.959
   * - chain 3 w, 1.6
     - 0.467, 0.201
     - 0.307, 0.199
     - 0.990
     - 0.274, 0.190
     - 0.945
   * - chain 3 w, 1.8
     - 0.565, 0.322
     - 0.382, 0.284
     - 0.880
     - 0.308, 0.273
     - 0.848
   * - chain 3 w, 2.0
     - 0.822, 0.444
     - 0.455, 0.415
     - 0.934
     - 0.389, 0.387
     - 0.871
   * - chain 4 w, 1.2
     - 0.127, 0.104
     - 0.182, 0.133
     - 1.434 (misses)
     - 0.138, 0.095
     - 1.087 (misses)
   * - chain 4 w, 1.4
     - 0.173, 0.138
     - 0.194, 0.185
     - 1.339 (misses)
     - 0.145, 0.132
     - 0.953
   * - chain 4 w, 1.6
     - 0.234, 0.189
     - 0.229, 0.208
     - 1.099 (misses)
     - 0.200, 0.185
     - 0.977
   * - chain 4 w, 1.8
     - 0.303, 0.255
     - 0.269, 0.264
     - 1.033
     - 0.268, 0.253
     - 0.990
   * - chain 4 w, 2.0
     - 0.415, 0.400
     - 0.381, 0.390
     - 0.976
     - 0.393, 0.397
     - 0.992

Two rounds meet the target in 14 of 15 groups and miss on chains at 4
widths and width 1.2. One round misses on chains at 4 widths from width 1.2
to 1.6, because it subtracts moving neighbours at ``sigma^2``. On isolated
ions one round scatters less than the reference, because one step from
``sigma^2`` stops short of the noisy fixed point.

Alarm
~~~~~

The alarm is measured on sequences of 32 frames of six ions, every other
ion moving with ``a = 1.0`` along a random direction, at 5,000 photons and
a background of 2 to 5. The positions move by 0.05 pixel RMS from frame to
frame. Isolated rows, chains at 4 widths and chains at 3 widths take turns,
12 sequences of each at widths 1.2, 1.35, 1.5, 1.6, 1.8 and 2.0.
``MOTION_BASE`` is the mean squared width of 256 still ions of the same
geometry and width under the same light. The average, its warm-up and the
alarm follow :doc:`tracking`, Micromotion averages, exactly, with ``k = 3``
and ``L = 0.125`` px² up to width 1.5 and ``k = 4`` and ``L = 0.25`` px²
above. The target is the alarm up in at least 99 % of the moving ions'
frames from frame 16 on and in at most 1 % of the still ions' frames. Each
row below judges 576 frames of moving ions and 576 of still ions, and
``make motion-study`` measured every figure of this subsection.

.. list-table:: Alarm with two width rounds (``make motion-study``)
   :header-rows: 1
   :widths: 10 16 13 13 17 17 14

   * - Width
     - Geometry
     - Moving up
     - Still up
     - vx + vy moving (px²)
     - vx + vy still (px²)
     - Target
   * - 1.2
     - isolated
     - 100.0 %
     - 0.0 %
     - 0.551 ± 0.111
     - -0.002 ± 0.086
     - meets
   * - 1.2
     - chain 4 w
     - 100.0 %
     - 0.0 %
     - 0.443 ± 0.129
     - 0.000 ± 0.094
     - meets
   * - 1.2
     - chain 3 w
     - 100.0 %
     - 39.4 %
     - 0.429 ± 0.173
     - 0.088 ± 0.112
     - misses
   * - 1.35
     - isolated
     - 100.0 %
     - 0.0 %
     - 0.529 ± 0.147
     - -0.012 ± 0.118
     - meets
   * - 1.35
     - chain 4 w
     - 100.0 %
     - 0.0 %
     - 0.475 ± 0.155
     - -0.002 ± 0.121
     - meets
   * - 1.35
     - chain 3 w
     - 99.7 %
     - 19.3 %
     - 0.409 ± 0.189
     - 0.035 ± 0.153
     - misses
   * - 1.5
     - isolated
     - 100.0 %
     - 0.5 %
     - 0.552 ± 0.192
     - 0.011 ± 0.161
     - meets
   * - 1.5
     - chain 4 w
     - 100.0 %
     - 0.7 %
     - 0.464 ± 0.200
     - 0.003 ± 0.164
     - meets
   * - 1.5
     - chain 3 w
     - 98.8 %
     - 25.7 %
     - 0.402 ± 0.222
     - 0.061 ± 0.169
     - misses
   * - 1.6
     - isolated
     - 100.0 %
     - 0.0 %
     - 0.538 ± 0.228
     - 0.001 ± 0.199
     - meets
   * - 1.6
     - chain 4 w
     - 100.0 %
     - 0.0 %
     - 0.466 ± 0.228
     - -0.031 ± 0.203
     - meets
   * - 1.6
     - chain 3 w
     - 77.6 %
     - 6.1 %
     - 0.354 ± 0.255
     - 0.079 ± 0.203
     - misses
   * - 1.8
     - isolated
     - 100.0 %
     - 0.0 %
     - 0.516 ± 0.348
     - -0.004 ± 0.287
     - meets
   * - 1.8
     - chain 4 w
     - 100.0 %
     - 0.0 %
     - 0.507 ± 0.351
     - -0.012 ± 0.291
     - meets
   * - 1.8
     - chain 3 w
     - 80.0 %
     - 1.04 %
     - 0.370 ± 0.351
     - 0.025 ± 0.291
     - misses
   * - 2.0
     - isolated
     - 100.0 %
     - 4.0 %
     - 0.559 ± 0.482
     - 0.068 ± 0.439
     - misses
   * - 2.0
     - chain 4 w
     - 98.3 %
     - 1.04 %
     - 0.491 ± 0.501
     - -0.031 ± 0.439
     - misses
   * - 2.0
     - chain 3 w
     - 84.4 %
     - 7.8 %
     - 0.398 ± 0.495
     - 0.016 ± 0.443
     - misses

The table is for two width rounds. The last two columns give the mean and
the standard deviation of one frame's ``vx + vy``, which do not depend on
the rule of the average. Two rounds meet the target on isolated ions and on
chains at 4 widths from width 1.2 to 1.8. With one round the alarm misses
in the same rows and also on chains at 4 widths from width 1.2 to 1.5,
where still ions beside moving ones have the alarm up in 8.5 % to 19.8 %
of their frames. The study prints every ion that misses, with the number of
frames in which its alarm was wrong.

The study also runs the rule before the warm-up, in which the first
estimate sets the average and every later one moves it by ``2^-k``, and the
reset values ``k = 3`` and ``L = 0.125`` px² with the warm-up. Up to width
1.5, where ``k = 3``, the two rules differ by at most 1.4 % of the frames
of a row. Above it they compare as follows, with two rounds (moving up,
still up).

.. list-table:: Alarm rules above width 1.5 (``make motion-study``)
   :header-rows: 1
   :widths: 10 16 24 24 26

   * - Width
     - Geometry
     - Rule, ``k = 4``, 0.25 px²
     - First estimate at full weight
     - Reset values, ``k = 3``, 0.125 px²
   * - 1.6
     - isolated
     - 100.0 %, 0.0 %
     - 100.0 %, 0.0 %
     - 100.0 %, 3.1 %
   * - 1.6
     - chain 4 w
     - 100.0 %, 0.0 %
     - 100.0 %, 0.0 %
     - 100.0 %, 1.2 %
   * - 1.6
     - chain 3 w
     - 77.6 %, 6.1 %
     - 72.2 %, 4.9 %
     - 98.6 %, 43.6 %
   * - 1.8
     - isolated
     - 100.0 %, 0.0 %
     - 100.0 %, 1.7 %
     - 100.0 %, 4.5 %
   * - 1.8
     - chain 4 w
     - 100.0 %, 0.0 %
     - 99.3 %, 0.9 %
     - 100.0 %, 5.9 %
   * - 1.8
     - chain 3 w
     - 80.0 %, 1.04 %
     - 78.0 %, 4.5 %
     - 95.1 %, 22.4 %
   * - 2.0
     - isolated
     - 100.0 %, 4.0 %
     - 98.1 %, 13.4 %
     - 100.0 %, 41.0 %
   * - 2.0
     - chain 4 w
     - 98.3 %, 1.04 %
     - 95.8 %, 8.9 %
     - 99.1 %, 11.3 %
   * - 2.0
     - chain 3 w
     - 84.4 %, 7.8 %
     - 81.9 %, 3.5 %
     - 91.8 %, 25.7 %

With the first estimate at full weight, that estimate still weighs about
0.38 at frame 16 with ``k = 4``. The warm-up removes the miss of isolated
ions at width 1.8 and brings isolated ions and chains at 4 widths at width
2.0 closer to the target. On chains at 3 widths it changes the figures both
ways. The reset values meet the target on no row above width 1.5, because
still ions have the alarm up in 1.2 % to 43.6 % of their frames, so you
must program ``MOTION_RATE`` and ``MOTION_LIMIT`` for such widths.

Two causes account for the remaining misses. First, on chains at 3 widths
each window holds the core of its neighbours. A still ion beside a moving
one then reads part of its neighbour's motion (0.016 to 0.088 px² on
average), and a moving ion reads 0.35 to 0.43 px², against 0.52 to 0.56 px²
when it is isolated. Neither the step rules studied nor the rule of the
average change that. Up to width 1.5 moving ions are up in 98.8 % to
100.0 % of their frames but still ions in 19.3 % to 39.4 %, and from width
1.6 on moving ions are up in only 77.6 % to 84.4 %, with still ions in
1.04 % to 7.8 %. Second, at width 2.0 a 9x9 window reaches only two widths
from the ion, and one frame's ``vx + vy`` scatters by 0.44 to 0.50 px².
Still isolated ions then have the alarm up in 4.0 % of their frames with
two rounds and 3.8 % with one, and they read 0.068 px² on average. On
chains at 4 widths the miss is narrow: moving ions are up in 98.3 % and
still ions in 1.04 % (6 of 576 frames) with two rounds, and in 99.1 % and
3.5 % with one.

Fixed-point estimates
~~~~~~~~~~~~~~~~~~~~~

``make accuracy`` and ``make test-fit.accuracy_ci`` run the width rounds on
every ion of the position accuracy frames, two rounds for the first half of
the ions and one for the rest. Every ion of a frame moves with one
amplitude of up to 1.5 pixel along one direction, and ``MOTION_BASE`` is
2.625 px² for every width, so ``vx`` and ``vy`` take both signs. The
fitter's ``vx`` and ``vy`` are compared with the float64 model.

.. list-table::
   :header-rows: 1
   :widths: 28 12 24 18 18

   * - Run
     - Estimates
     - Within 1/64 px² of the model
     - Largest difference (px²)
     - Motion flags that differ
   * - ``make accuracy``
     - 6,055
     - 99.934 % (4 outside)
     - 0.0217
     - 0
   * - ``make test-fit.accuracy_ci``
     - 919
     - 100 %
     - 0.0069
     - 0

The four estimates outside lie in crystals at two widths with 500 photons
and a background of 20. The RMS difference was 0.0014 px² (vx) and 0.0015
px² (vy). With the width rounds on, every position of both runs lay within
1/64 pixel of the model and the RMS position error against the truth was
1.0000 times the model's.

Solver
------

One solver serves every ion of a round. It scales the system, factors
``H = L D L^T``, solves for ``d`` and updates the parameters as `Rounds`_
and `Formats and accuracy`_ describe. The row pipeline hands it the normal
equations and the parameters of an ion through a queue of two places.

The solver takes a system from the queue on the first cycle of every period
of five cycles, counted from the start of the round. Every system then
follows the same schedule, in which no unit is needed twice at the same
point of the period, so the systems in flight never meet on a unit.

The row pipeline must therefore send at most one system every five cycles.
It sends one system per ion, after the ion's last slot, and an ion takes
``P_i = k_i * (m_i + 1)`` slots (see `Timing`_), at least ``k_i``, which is
5, 7 or 9. Two systems are therefore at least five cycles apart, at most one
arrives in a period, and the queue of two places never holds more than one.
The fitter's checker asserts the spacing and the queue level in every
simulation, and ``pxt_cover_fit_rows`` and ``pxt_cover_fit_queue`` in
``dv/formal`` prove them for any window of five rows or more.

.. list-table::
   :header-rows: 1
   :widths: 42 10 48

   * - Unit
     - Count
     - Use
   * - Multiply unit: a 40 by 42-bit product rounded to 24 fraction bits,
       saturated, or subtracted from a third operand and saturated
     - 7
     - 34 of the 35 cycles that the seven have in a period: the factor, the
       substitutions and the two position steps over ``a``
   * - Reciprocal (``pxt_recip``): a table seed and two Newton-Raphson steps
     - 1
     - Every cycle: the four pivots and ``a``
   * - Step shifter
     - 2
     - The amplitude and background steps, and the two position steps

A multiply unit takes three cycles from its issue. The schedule selects
the two factors in the cycle before the issue and the unit registers them,
so that the select and the products are never in one cycle. An operand
that a register of the solver takes in that cycle is taken from the
register's input. The unit then multiplies 14-bit slices of both factors
in the first cycle, sums the nine slice products and rounds in the second,
and saturates or subtracts in the third.

The row pipeline sums the position columns of ``J`` without their common
factor ``a = A / sigma``, so the solver divides the two position steps by
``a`` at the end. The steps of a damped ion are shifted back to the
parameter scales by one place more than the others, which halves them
exactly before the clip. The update of a system leaves the solver 91 cycles
after the queue hands the system over, so 92 to 96 cycles after it arrives.

A width round uses the same pipeline and schedule. Its own-model factors
carry ``w = t * r`` in place of ``u``, where ``t = (X - x)^2 / (2 s)`` is the
exponential table's argument and ``r = 2^k / s`` is the ratio of the axis,
with ``k`` chosen so that ``r`` lies in [1.9, 3.8] (its rounding can pass
3.8 by a few units in the last place). The width column of
``J`` is then ``(A / 2^k) * G * w``, so the row pipeline sums ``G * w``
where a position round sums ``G * u``, and the solver takes ``a = A`` and
shifts each width step back by ``k`` more places. The range of ``r`` is the
largest in which ``(G * w)^2``, at most ``(0.368 r)^2`` and so below 1.96,
stays within the factor format. A smaller ``r`` leaves the factors of a window near the ion
with too few bits, and a window whose width column is exactly a multiple
of the amplitude column then misses the pivot test. The update then clips the two steps to ``C``
and clamps the squared widths to the band of the ion's species instead of
the window, and a width round's steps are never halved.

The update writes the squared widths with the amplitude and background
into the width table, and two reciprocal square root units make each
axis' inverse width ``1 / sqrt(s)`` and ratio on the way. They add 5
cycles, and the next round reads its first parameters 9 cycles after the
last update of the round before, so no round reads a width that is not
yet written. The fitter's checker asserts that order.

The output reads ion ``k`` of the frame ``4 + k`` cycles after the last
update of the last width round, or later under backpressure. When that
update belongs to ion 0, the read comes before the table holds it, and
when it belongs to ion 1, in the cycle of its table write. The fitter
therefore keeps every width-round update until
its table write, in a line of ``RsqrtStages + 1`` places (the update of the
cycle and those of the five cycles before it, ``RsqrtStages`` being the
depth of the reciprocal square root). An output read of an ion found in
the line takes the squared widths of its newest update there and leaves
the table alone, because the macro's data for a read of the address being
written is undefined. This holds whatever the spacing of the updates.
The checker asserts that every table write comes exactly ``RsqrtStages``
cycles after its update, and that a read of a pending update takes it.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

Each axis' inverse width and ratio come from ``pxt_fit_rsqrt``, whose result
is exact to the bit as given here. It takes a squared width code ``s``
(unsigned Q9.14, 23 bits) and gives its results five cycles later, one
input a cycle.

1. Normalize. With ``p`` the index of the highest set bit of ``s`` (0 for
   ``s = 0``), ``e = floor(p / 2)`` and the mantissa
   ``m = floor(s * 2^16 / 4^e) mod 2^18``, unsigned Q2.16 in [1, 4) for
   ``s > 0``. The input is low when ``s = 0`` or ``e < 5``.

2. Seed. The index ``j = floor(m / 2^10)`` (the top eight bits of ``m``)
   selects ``a_j`` and ``b_j``. With ``q = 2 * max(j, 64) + 1``,
   ``y_j = isqrt(floor(2^43 / q))``, the largest integer whose square is
   not above ``floor(2^43 / q)``, so ``y_j`` is ``1 / sqrt(q / 128)`` with
   18 fraction bits, truncated. Then ``a_j = floor((3 * y_j + 1) / 2)`` and
   ``b_j = floor((y_j^3 + 2^36) / 2^37)``, which are ``3 y / 2`` and
   ``y^3 / 2`` rounded to nearest (half up) at 18 fraction bits.

3. Newton step. ``y = (a_j - floor(m * b_j / 2^16)) mod 2^19``.

4. Inverse width, unsigned Q2.16. For a low input it is ``2^18 - 1``.
   Otherwise ``v = y`` when ``e = 5`` and
   ``v = floor((y + 2^(e - 6)) / 2^(e - 5))`` when ``e > 5``, and the result
   is ``v``, or ``2^18 - 1`` when ``v >= 2^18``.

5. Ratio and shift. The lift is ``L = 1`` for ``m < 68985``, ``L = 2``
   for ``m < 137970`` and ``L = 3`` above. The ratio, unsigned Q2.16 in
   18 bits, is ``floor((y^2 + 2^(19 - L)) / 2^(20 - L)) mod 2^18``, and the
   shift is ``k = 2e - 14 + L``.

Timing
------

Each round streams its ions through the row pipeline in arrival order. The
pipeline has eight model lanes beside the residual and the sums. For window
row ``r`` of ion ``i`` it issues ``m_i = ceil(n_i / 8)`` neighbour passes,
in which lane ``l`` of pass ``p`` evaluates neighbour ``8p + l`` of the
ion's list, and then the own pass, in which lane 0 evaluates the ion's own
model and the residual of the row is formed. A lane looks up the row factor
of its model and multiplies it by the model's nine column factors, which
already carry the amplitude. An ion therefore takes

.. code-block:: text

   P_i = k_i * (m_i + 1)

cycles of the pipeline, with ``n_i`` neighbours and window size ``k_i``.

The column factors come from a column-factor unit that works ahead of the
pipeline. For each ion it computes the neighbour mask (all 64 ions against
the window box at once), reads the ion's own parameters and then those of
its neighbours, one a cycle in index order, and feeds the neighbours in
groups of eight to eight table units. A group takes nine cycles, one window
column a cycle in every lane, so the unit makes eight lookups a cycle. A
ninth table unit makes the own model's factors of the ion's ``k_i``
columns. The factors go into one of four sets of the neighbour store,
chosen by the ion's place in the round modulo 4 (its index in a position
round), and the pipeline takes the set once it is complete. A set is free again once the pipeline has sent the ion's
system.

The round's start pulse is cycle 0. For ion ``i`` (0 to ``N - 1``) of the
round the cycles below follow one another; ``max`` of a term of a missing
ion is left out. A width round numbers only its estimated ions, in arrival
order, and ``N`` is their count, while ``n_i`` still counts every
neighbour of the ion.

1. The column-factor unit takes the ion at
   ``A_0 = 6`` and ``A_i = max(A_{i-1} + k_{i-1}, B_{i-1} + 1, F_{i-4} + 1)``.
2. It reads the neighbours one a cycle from ``A_i + 1``, in groups of
   eight (the last group of an ion holds the rest). The reads of a group
   start no earlier than the cycle in which the group before it, of this or
   an earlier ion, is launched. A group is launched at
   ``max(its last read + 2, the launch before it + 9)``. ``B_i`` is the
   cycle of the ion's last read, or ``A_i`` without neighbours.
3. The set is complete at ``Y_i = max(A_i + k_i + 15, G_i + 23)``, where
   ``G_i`` is the launch of the ion's last group; the second term is left
   out without neighbours.
4. The pipeline starts the ion at ``S_0 = Y_0 + 1`` and
   ``S_i = max(S_{i-1} + P_{i-1}, Y_i + 1)``.
5. The set is free from ``F_i + 1``, with ``F_i = S_i + P_i + 23``.

With ``E = S_{N-1} + P_{N-1}``, round ``r`` takes

.. code-block:: text

   T_r = 5 * ceil((E + 23) / 5) + 95

cycles, and a frame takes

.. code-block:: text

   T_frame = T_1 + T_2 + ... + T_R + T_{R+1} + ... + T_{R+W} + N + 6

cycles from the cycle its EOF beat is taken, with the fit engine idle, to
the cycle its own EOF beat leaves, with ``fit_track_ready`` held high. All
position rounds of a frame take the same time, and so do all its width
rounds, which are as long as position rounds when every ion is estimated.
``N`` in the last term is the frame's ion count. The rounding up is the wait for the
solver's next period, and the 95 cycles are the solver, the barrier and the
start of the next round. A frame without ions, or an aborted one, gives its
two beats within 4 cycles of being taken.

When the pipeline never waits for a set, ``E = Y_0 + 1 + P_0 + ... +
P_{N-1}``. In a frame whose ions all have 9x9 windows and the same
neighbour count, that holds for 1 to 4 neighbours and for 9 or more. Ions
without neighbours, with 5 to 8, or with 5x5 and 7x7 windows can make the
pipeline wait, because the column-factor unit then cannot refill the sets
in time, and step 4 gives the wait.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Frame (9x9 windows, 4 rounds, every ion with the same count)
     - Cycles a round
     - Cycles a frame
     - Measured
   * - 64 ions, 63 neighbours each
     - 5,405
     - 21,690
     - 21,690
   * - 64 ions, 6 neighbours each
     - 1,340
     - 5,430
     - not measured
   * - 32 ions, 2 neighbours each
     - 730
     - 2,958
     - 2,958

The first three columns are those of the formula, and ``make
test-fit.review`` measured the last one. It also found the formula exact on
64 ions in clusters with 7 to 20 neighbours, on 12 ions of window sizes 5 to
9 and on 64 ions with 0 to 63 neighbours. The first row is the worst case of
the specification's 2D throughput target, whose frames come every 32,768
cycles. The 64-ion frame of the release before this one, with six
neighbours each, took 17,015 cycles.

Width rounds add their own rounds to these frames. With every ion
estimated, the frames above take

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Frame (9x9 windows, 4 rounds, every ion estimated)
     - Cycles with ``W = 1``
     - Cycles with ``W = 2``
     - Measured, ``W = 2``
   * - 64 ions, 63 neighbours each
     - 27,095
     - 32,500
     - 32,500
   * - 64 ions, 6 neighbours each
     - 6,770
     - 8,110
     - not measured
   * - 32 ions, 2 neighbours each
     - 3,688
     - 4,418
     - not measured

The first two columns are those of the formula. ``make
test-fit.motion_review`` measured the last one and found the formula exact
on frames with enabled and disabled species. The first row is the worst
case of the 2D throughput target with both width rounds, and it leaves
268 cycles of the 32,768.

Number of lanes
~~~~~~~~~~~~~~~

Eight lanes were chosen from that worst case, a compact 64-ion crystal at
two widths with width 1.2 and 9x9 windows, in which every ion has 63
neighbours. An ion then takes ``9 * (ceil(63 / K) + 1)`` cycles with ``K``
lanes, and a frame of four rounds about 1,000 cycles more than
``4 * 64`` such ions.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Lanes
     - Cycles an ion
     - Cycles a frame, about
   * - 4
     - 153
     - 40,200, above the frame time
   * - 5
     - 126
     - 33,300, above the frame time
   * - 6
     - 108
     - 28,700
   * - 8
     - 81
     - 21,700

Six lanes would meet the frame time with a margin of 12 %. Eight were
chosen because the neighbour store then fits its macros exactly: 63
neighbours fill eight passes of eight, so four sets take 32 words, the depth
of the register-file macro. Six lanes would need 11 passes a set and 44
words, which is two macros deep, or two sets, which cannot hide the column
factor unit's latency. Eight lanes also leave a margin of 34 % for the
frame, and ``ceil(n / 8)`` is a shift.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 35 25 40

   * - Store
     - Size
     - Contents
   * - Window buffer (``pxt_ram_sp``)
     - 2 x 576 x 153 bits
     - One word per window row (9 pixels and their valid bits), 64 ions of
       up to 9 rows a half
   * - Pass-through table (``pxt_ram_1r1w``)
     - 2 x 64 x 98 bits
     - Species, scores, best score and margin
   * - Initial-estimate table (``pxt_ram_1r1w``)
     - 2 x 64 x 87 bits
     - Round 0 parameters of every ion
   * - Position table (flops)
     - 2 x 64 x 18 bits
     - Window centres and species, compared in parallel by the neighbour
       mask
   * - Round tables (``pxt_ram_1r1w``)
     - 2 x 64 x 87 bits
     - Parameters of the odd and even rounds
   * - Width tables (``pxt_ram_1r1w``)
     - 2 x 64 x 165 bits
     - Amplitude, background, and the squared width, inverse width, ratio
       and shift of each axis, of the odd and even width rounds
   * - Pending width updates (flops)
     - 5 x 54 bits
     - Valid bit, parity, ion and squared widths of the updates on their
       way to the width table
   * - Flags (flops)
     - 64 x 3 bits
     - ``converged`` and ``clipped`` of the last round, and whether the
       ion has a neighbour
   * - Motion flags (flops)
     - 64 x 4 and 2 x 64 bits
     - Whether the ion is estimated, ``converged`` of the last width round,
       ``clipped`` and ``singular`` of any, and ``saturated`` of each
       half
   * - Neighbour mask (flops)
     - about 1,200 bits
     - Box distances of the 64 ions to one window, the qualified mask and
       the mask of the next ion
   * - Neighbour store (ten ``pxt_ram_1r1w``)
     - 32 x 312 and 9 x 32 x 184 bits
     - Four sets of eight passes: the row positions and inverse widths
       along y of eight neighbours, and for each window column their
       amplitudes times column factors (unsigned Q13.10), in 43
       ``fakeregfile_32x46`` macros
   * - Own factors (flops)
     - 4 x about 1,400 bits
     - Parameters, widths, column factors and amplitude times column
       factors of the own model of each set
   * - Column-factor lanes (flops)
     - about 2,200 bits
     - A group of eight neighbours being read, the eight being looked up,
       and the amplitudes of up to four groups in the table units
   * - Solver queue (flops)
     - 2 x 569 bits
     - Normal equations and parameters of up to two ions
   * - Solver stages (flops)
     - about 9,300 bits
     - Intermediate values of the up to 18 systems in flight, each moved on
       once a period

The neighbour store is read by the pipeline only from a set that it has
taken and written by the column-factor unit only into a set that the
pipeline has not taken, so no word is read and written in one cycle; the
fitter's checker asserts both. Round 1 reads the initial estimates, round
``r`` reads the round table of parity ``r-1`` and writes the other one,
and the output reads the table of round ``R``. The width rounds read the
table of round ``R`` and write none. Width round ``w`` writes the width
table of parity ``w``, width round 2 reads the other one for its estimated
ions, and the output reads the width table of round ``W``.

Verification
------------

The testbench, float64 model, accuracy measurement and round scheme study
in ``dv/units/fit``, ``dv/model`` and ``dv/scripts`` are written from this
chapter, not from the RTL. The model is checked against
``scipy.optimize.least_squares`` on isolated ions and at the fixed point of
coupled chains, where every ion's fit must equal a SciPy fit of its window
less its converged neighbours.

The checker ``pxt_fitter_chk`` is bound to the unit. It checks the
following:

* The ion beat holds until taken, and no control output or beat is
  unknown.
* Each frame gives one SOF beat, at most 64 ion beats and one EOF beat in
  order, and an aborted frame gives no ion beat.
* Every ion lies inside the frame window.
* Solver results arrive only inside a round, one per ion.
* The solver's queue never refuses a system, two systems are at least
  five cycles apart, and a round starts only when the solver is idle.
* The neighbour store is read and written only in sets that the row
  pipeline and the column-factor unit hold.
* The estimate mask and its count are known from reset.
* The output queue, whose reads are issued against its count, never
  refuses a beat.
* Every ion beat carries its round-table position rounded as
  `Flags and output`_ gives.

For the width rounds it checks the following:

* They write no position and change no position flag.
* An ion is estimated exactly when its frame has width rounds and its
  species the estimator.
* The motion fields of an ion not estimated are zero.
* Width round 2 reads the width table only after every ion of round 1 is
  written into it.
* The species pass never meets a width-round update.
* Every width-table write comes ``RsqrtStages`` cycles after its update.
* The output takes the squared widths of each ion's last update, from the
  pending updates while its table write is still to come.

The RAM checker
bound to every ``pxt_ram_1r1w`` forbids a read of the address being
written. The spacing and queue checks above hold in the width rounds as
well. The cover points of ``pxt_fitter_cov`` include
every motion flag on an ion beat, a squared width clamped to its band,
frames of one and of two width rounds, output reads served by the pending
updates (``c_out_bypass``), and such a read in the cycle of the table
write (``c_out_bypass_write``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``make test-fit.unit``
     - 17 of 17 testcases pass
   * - ``make test-fit.random_start``
     - 17 of 17 testcases pass
   * - ``make test-fit.review``
     - 3 of 3 testcases pass, including the cycle rules of `Timing`_,
       exact on every frame of the testcase
   * - ``make test-fit.neighbours``
     - 6 of 6 testcases pass: neighbour counts 0 to 63 and around the lane
       boundaries, the reach edge, the frame edge and a saturated pixel in a
       neighbour's light
   * - ``make test-fit.review_solver``
     - 2 of 2 testcases pass
   * - ``make test-fit.rounds``
     - Passes: on every chain and crystal of the test the RMS error
       against the truth after rounds 2 to 4 is not above that after
       round 1 by more than its allowance
   * - ``make test-fit.accuracy_ci``
     - Passes, with the figures of `Formats and accuracy`_
   * - ``make test-fit.motion``
     - 9 of 9 testcases pass. Of 411 motion estimates of the first eight,
       every one lies within 1/64 px² of the float64 model, the largest
       difference is 0.0063 px², and the flags match where the model's
       compared quantity is not near its limit. In the ninth, each of 12
       frames reads its ion 1 in the cycle of that ion's width-table write,
       and the estimate mask and its count read 0 after reset
   * - ``make test-fit.mac``
     - 1 of 1 testcase passes: 9,000 products of full-range operands, back
       to back and with gaps, equal the multiply unit of `Solver`_ for
       every operation
   * - ``make test-fit.rsqrt``
     - 6 of 6 testcases pass, with every inverse width, ratio and shift
       equal to the rules of `Reciprocal square root`_
   * - ``make test-fit.motion_review``
     - 5 of 5 testcases pass, including the cycle rules of `Timing`_ for
       width rounds over enabled and disabled species, exact on every frame.
       On the fitter with the width-table bypass the 64-ion frame with two
       width rounds still takes 32,500 cycles
   * - ``make test-top.measure``, in a run before the two rotation words
       of the record
     - 5 of 5 testcases passed with four position and two width rounds and
       every species estimated (the row now has six). The 32-ion linear
       record left at most 15,354 cycles after the last pixel (15,357 with
       the rotation words), the dense chain at most 10,114 (10,120 with the
       rotation words) and the two staggered rows at most 12,752.
       Back-to-back 2D frames kept ``tready`` high with all 256 ions of
       four frames estimated, but of the compact crystal at two widths only
       3 of 64 ions reached the fitter, so that row does not load the
       lanes. The fitter's worst case is the 32,500-cycle frame of
       `Timing`_
   * - ``make test-top.motion`` and ``make test-top.measure`` at
       ``PXT_TB_SEED`` 1 to 4, on the fitter with the width-table bypass
     - ``random_motion_segments``, ``random_motion_segments_2d`` and
       ``throughput_compact_crystal_2d``, which read the width table at the
       address being written before the bypass, pass at every seed, each
       run on its own with cocotb's test filter. Positions lie within
       0.00202 pixel of the model, and the estimates of the random segments
       within 0.00145 px². The whole ``top.motion`` row did not end within
       its limit on a loaded machine, and its
       ``registers_changed_between_frames`` failed on a check of the
       testbench, not of the block, which was then mended (see
       :doc:`verification`)
   * - ``dv/scripts/coverage.py``, the script of ``make coverage``, on
       ``fit.motion`` and on ``top.measure``
     - ``c_out_bypass`` is hit 24 times and ``c_out_bypass_write`` 12 times
       in ``fit.motion``, and 2 times and once in
       ``throughput_compact_crystal_2d`` at ``PXT_TB_SEED`` 2. ``make test``
       counts no cover point
   * - ``PXT_SEED=N make test-fit.<row>`` at ``N`` of 2, 3 and 4, on the
       fitter with the width-table bypass
     - At seed 2 every fitter row passes except
       ``fit.motion::test_estimate_lane_counts``, whose position of
       :doc:`known_issues` is unchanged. At seeds 3 and 4 ``fit.motion``,
       ``fit.motion_review``, ``fit.unit``, ``fit.review`` and
       ``fit.neighbours`` pass, and the other rows were not run
   * - ``make accuracy``
     - Passes with width rounds on (see `Micromotion study`_ for the
       motion part): every position within 1/64 pixel of the model. On the
       fitter with the width-table bypass every figure of
       `Fixed-point estimates`_ is unchanged, and the 6,055 positions lie
       within 0.00402 pixel of the model
   * - ``make fit-study``
     - Not rerun since the width rounds, which do not change positions
   * - ``make synth-pxt_fitter``
     - 379,936 cells, 76,488 um² of which 22,532 um² of macros (58, with 3
       for the width tables and 3 more for the neighbour store), layout
       estimate +2 ps (met), ideal-clock slack -264 ps (marginal, see
       :doc:`known_issues`) from the row factor of a neighbour lane to the
       slice products of its column multipliers, in 6:35 of wall time and
       1.24 GB. Before its multiply units registered their operands, the
       fitter had 375,665 cells and 75,798 um², and before the width rounds
       359,309 cells and 72,418 um²
   * - ``make equiv-pxt_fitter``
     - Equivalent, in about 5 minutes on 3 threads (``SYN_THREADS=3
       EQ_WALL_S=4000``), with the timed reset release. Its synthesis wrote,
       byte for byte, the netlist that was laid out
   * - ``make pnr-pxt_fitter``
     - 446,351 cells and 58 macros routed on a die of 419.4 x 419.4 um at
       49% utilization, with no DRC fault or unrouted net. Setup +113.9 ps
       and recovery +359.1 ps at WC, hold +9.4 ps and removal +188.2 ps at
       BC, 139 mW at WC, in 9:08 of wall time and 5.7 GB on 3 threads
   * - ``make equiv-routed-pxt_fitter EQ_ROUTED_HINTS=1``
     - Equivalent, with the stages of ``make equiv-pxt_fitter``
       as hints, in about 6 minutes on 3 threads
