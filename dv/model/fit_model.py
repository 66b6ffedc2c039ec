"""Float64 fitter model

The same Gauss-Newton fit as the fitter, in float64 with an exact
exponential. Use it as

    results = fit_frame(ions, windows, cfg)

``ions`` lists the initial estimates of one frame in arrival order
(``FitIon``: species, integer window centre ``x``, ``y``, ``amplitude`` and
``background`` in Q12.4 codes). ``windows[i]`` is ion i's window as a pair
``(pix, valid)`` of size x size arrays, row 0 first and column 0 leftmost,
with pixel codes as signed integers and a boolean valid mask. ``cfg`` is a
``FitConfig`` (PSF width codes, window sizes, ``fit_iters``, the
``FIT_CONVERGE`` code, the frame window and the ``MOTION_*`` fields). The
result is one ``FitResult`` per ion in the same order, with the float
parameters, the reported Q10.8 position, the flags and what the flags were
decided on. Only the first 64 ions are fitted, as in the fitter.

With ``motion_rounds`` 1 or 2 and the species' bit of ``motion_enable``
set, the width rounds run after the position rounds and
``FitResult.motion`` holds the estimate (``MotionResult``). Otherwise it
holds an estimate with every field 0, as the ion beat carries it.
"""

from dataclasses import dataclass, field

import numpy as np

MAX_IONS = 64
STEP_LIMIT = 1.0
STEP_HELD = 32.0 - 2.0 ** -14
PIVOT_RATIO = 2.0 ** -12
MIN_SHAPE_ENERGY = 2.0 ** -4
AMPLITUDE_RANGE = (1.0, 8191.0 + 63.0 / 64.0)
BACKGROUND_RANGE = (-2048.0, 2047.0 + 63.0 / 64.0)
RESIDUAL_RANGE = (-32768.0, 32768.0 - 2.0 ** -8)
RESIDUAL_SUM_RANGE = (-2.0 ** 20, 2.0 ** 20 - 2.0 ** -11)
CODE_SCALE = 16.0
Q8 = 256.0

# Width rounds
MAX_WIDTH_ROUNDS = 2
WIDTH_STEP_LIMIT = 2.0
BAND_LOW_SCALE = 0.5
BAND_HIGH_OFFSET = 2.5
MOTION_SCALE = 512.0
MOTION_CODE_RANGE = (-8192, 8191)
MOTION_BASE_SCALE = 4096.0


@dataclass
class FitConfig:
    psf_code: tuple = (24, 24, 24, 24)
    tmpl_size: tuple = (9, 9, 9, 9)
    fit_iters: int = 4
    converge_code: int = 0x10
    win_width: int = 128
    win_height: int = 32
    motion_rounds: int = 0
    motion_enable: int = 0
    motion_base: tuple = (0, 0, 0, 0)
    motion_converge: int = 0x40

    def sigma(self, species):
        """PSF width in pixels; SH_PSF is unsigned Q4.4 and codes below 8 count as 8."""
        return max(self.psf_code[species], 8) / 16.0

    @property
    def rounds(self):
        return min(max(self.fit_iters, 1), 4)

    @property
    def converge_threshold(self):
        return self.converge_code / Q8

    @property
    def width_rounds(self):
        """ROUNDS of MOTION_CTRL; 3, which the register refuses, is used as 2."""
        return min(max(self.motion_rounds, 0), MAX_WIDTH_ROUNDS)

    def estimating(self, species):
        return self.width_rounds > 0 and bool((self.motion_enable >> species) & 1)

    def baseline(self, species):
        """MOTION_BASE in px^2 (unsigned Q4.12)."""
        return self.motion_base[species] / MOTION_BASE_SCALE

    @property
    def width_threshold(self):
        return self.motion_converge / MOTION_BASE_SCALE


@dataclass
class WidthScheme:
    """Step rule of the width rounds: the specification's unless a study changes it.

    ``damping`` scales the step of width round 2 (1.0 is no damping) and
    applies to every ion, or only to ions with a neighbour when
    ``damp_coupled_only`` is set. The band is
    [band_low_scale * sigma^2, sigma^2 + band_high_offset]."""
    step_limit: float = WIDTH_STEP_LIMIT
    band_low_scale: float = BAND_LOW_SCALE
    band_high_offset: float = BAND_HIGH_OFFSET
    damping: float = 1.0
    damp_coupled_only: bool = False

    def band(self, sigma):
        variance = sigma * sigma
        return self.band_low_scale * variance, variance + self.band_high_offset


SPEC_WIDTH_SCHEME = WidthScheme()


@dataclass
class FitIon:
    species: int
    x: int
    y: int
    amplitude: int
    background: int
    scores: tuple = (0, 0, 0, 0)
    best_score: int = 0
    margin: int = 0


@dataclass
class MotionResult:
    """Micromotion estimate of one ion.

    ``vx``, ``vy`` are sx - b_s and sy - b_s in float64, ``vx_code`` and
    ``vy_code`` the signed Q5.9 integers of the ion beat. ``steps`` holds
    the damped, unclipped (dsx, dsy, dA, dB) of every width round (None
    when singular) and ``step`` the last of them. ``moves`` holds every
    round's sx + cx and sy + cy before the band (None when singular) and
    ``moved`` the last round's, and ``history`` the parameters (None when
    singular) and pivot ratio of every width round."""
    estimated: bool = False
    converged: bool = False
    clipped: bool = False
    singular: bool = False
    saturated: bool = False
    sx: float = 0.0
    sy: float = 0.0
    amplitude: float = 0.0
    background: float = 0.0
    vx: float = 0.0
    vy: float = 0.0
    vx_code: int = 0
    vy_code: int = 0
    step: tuple = None
    steps: list = field(default_factory=list)
    moves: list = field(default_factory=list)
    moved: tuple = None
    pivot_ratio: float = 0.0
    history: list = field(default_factory=list)

    @property
    def flags_code(self):
        """pxt_motion_flags_t: estimated, converged, clipped, singular, saturated from bit 4 down."""
        return (int(self.estimated) << 4 | int(self.converged) << 3 | int(self.clipped) << 2
                | int(self.singular) << 1 | int(self.saturated))


@dataclass
class FitResult:
    """One fitted ion. ``step`` is the last round's damped, unclipped (dx, dy, dA, dB),
    ``moved`` the last round's x + sx and y + sy before the clamp,
    ``pivot_ratio`` the least D[k] / H[k][k] of the last round and
    ``history`` the parameters (None when singular) and pivot ratio of
    every round."""
    x: float
    y: float
    amplitude: float
    background: float
    x_q8: int
    y_q8: int
    converged: bool
    clipped: bool
    # The crowded flag bit is reserved and always reads 0
    crowded: bool = False
    singular: bool = False
    neighbours: list = field(default_factory=list)
    step: tuple = None
    moved: tuple = None
    pivot_ratio: float = 0.0
    history: list = field(default_factory=list)
    motion: MotionResult = field(default_factory=MotionResult)


def window_grid(x, y, size):
    """Frame-window coordinates of every window pixel (columns, rows)."""
    half = size // 2
    cols = x - half + np.arange(size, dtype=np.float64)
    rows = y - half + np.arange(size, dtype=np.float64)
    return np.meshgrid(cols, rows)


def gaussian(grid_x, grid_y, x, y, sigma):
    """Unit-amplitude Gaussian sampled at pixel centres."""
    return np.exp(-((grid_x - x) ** 2 + (grid_y - y) ** 2) / (2.0 * sigma * sigma))


def elliptic_gaussian(grid_x, grid_y, x, y, sx, sy):
    """Unit-amplitude Gaussian with squared widths sx, sy along the axes."""
    return np.exp(-(grid_x - x) ** 2 / (2.0 * sx) - (grid_y - y) ** 2 / (2.0 * sy))


def find_neighbours(ions, cfg):
    """Neighbour list of every ion in arrival order.

    Ion j is a neighbour of ion i when its integer window centre lies within
    three of its own widths of ion i's window box, 256 (dx^2 + dy^2) <=
    9 max(psf_j, 8)^2 with dx, dy the distances to the box. Every qualifying
    ion is kept, however many there are.
    """
    lists = []
    for i, ion in enumerate(ions):
        half = cfg.tmpl_size[ion.species] // 2
        found = []
        for j, other in enumerate(ions):
            if j == i:
                continue
            box_x = max(abs(ion.x - other.x) - half, 0)
            box_y = max(abs(ion.y - other.y) - half, 0)
            reach = max(cfg.psf_code[other.species], 8)
            if 256 * (box_x ** 2 + box_y ** 2) <= 9 * reach * reach:
                found.append(j)
        lists.append(found)
    return lists


def ldl_solve(matrix, rhs):
    """Solve H d = b by H = L D L^T; returns (d or None, least D[k] / H[k][k]).

    The system counts as singular when a pivot D[k] <= 2^-12 H[k][k].
    """
    n = len(rhs)
    lower = np.eye(n)
    diag = np.zeros(n)
    ratio = np.inf
    singular = False
    for j in range(n):
        diag[j] = matrix[j, j] - np.sum(lower[j, :j] ** 2 * diag[:j])
        ratio = min(ratio, diag[j] / matrix[j, j] if matrix[j, j] > 0.0 else -np.inf)
        if not diag[j] > PIVOT_RATIO * matrix[j, j]:
            singular = True
            break
        for i in range(j + 1, n):
            lower[i, j] = (matrix[i, j] - np.sum(lower[i, :j] * lower[j, :j] * diag[:j])) / diag[j]
    if singular:
        return None, ratio
    forward = np.zeros(n)
    for i in range(n):
        forward[i] = rhs[i] - np.dot(lower[i, :i], forward[:i])
    scaled = forward / diag
    solution = np.zeros(n)
    for i in reversed(range(n)):
        solution[i] = scaled[i] - np.dot(lower[i + 1:, i], solution[i + 1:])
    return solution, ratio


def normal_equations(data, valid, grid_x, grid_y, params, sigma):
    """H and b of one ion at params (x, y, A, B) over its valid pixels.

    ``data`` is the window less the neighbour models, and the residual is
    saturated to the signed Q15.8 range.
    """
    x, y, amplitude, background = params
    shape = gaussian(grid_x, grid_y, x, y, sigma)
    weight = valid.astype(np.float64).reshape(-1)
    residual = np.clip(data - (amplitude * shape + background), *RESIDUAL_RANGE).reshape(-1)
    jac = np.stack([
        amplitude * shape * (grid_x - x) / (sigma * sigma),
        amplitude * shape * (grid_y - y) / (sigma * sigma),
        shape,
        np.ones_like(shape),
    ]).reshape(4, -1)
    jac_w = jac * weight

    # The residual sums, taken without the factor A / sigma of the position
    # terms, saturate row by row at their 32-bit Q20.11 range
    unscaled = np.array([sigma / amplitude, sigma / amplitude, 1.0, 1.0])
    return jac_w @ jac.T, saturated_sums(jac_w, residual, unscaled, grid_x.shape[0])


def saturated_sums(jac_w, residual, unscaled, size):
    """b = J^T w e, summed row by row with each sum times ``unscaled`` held in Q20.11."""
    rows_w = (jac_w * unscaled[:, None]).reshape(4, size, size)
    rows_e = residual.reshape(size, size)
    sums = np.zeros(4)
    for r in range(size):
        sums = np.clip(sums + rows_w[:, r, :] @ rows_e[r], *RESIDUAL_SUM_RANGE)
    return sums / unscaled


def width_normal_equations(data, valid, grid_x, grid_y, position, params):
    """H and b of one ion's width round at params (sx, sy, A, B), position held.

    The width sums saturate without their factors A / 2^k, where 2^k / s
    lies in [1.9, 3.8] for the axis' squared width s, as the position sums
    do without A / sigma.
    """
    x, y = position
    sx, sy, amplitude, background = params
    shape = elliptic_gaussian(grid_x, grid_y, x, y, sx, sy)
    weight = valid.astype(np.float64).reshape(-1)
    residual = np.clip(data - (amplitude * shape + background), *RESIDUAL_RANGE).reshape(-1)
    scale_x = amplitude / (2.0 * sx * sx)
    scale_y = amplitude / (2.0 * sy * sy)
    jac = np.stack([
        scale_x * shape * (grid_x - x) ** 2,
        scale_y * shape * (grid_y - y) ** 2,
        shape,
        np.ones_like(shape),
    ]).reshape(4, -1)
    jac_w = jac * weight
    unscaled = np.array([width_shift(sx) / amplitude, width_shift(sy) / amplitude, 1.0, 1.0])
    return jac_w @ jac.T, saturated_sums(jac_w, residual, unscaled, grid_x.shape[0])


def initial_params(ion):
    return np.array([
        float(ion.x),
        float(ion.y),
        float(np.clip(ion.amplitude / CODE_SCALE, *AMPLITUDE_RANGE)),
        ion.background / CODE_SCALE,
    ])


def fit_frame(ions, windows, cfg, rounds=None, width_rounds=None, scheme=SPEC_WIDTH_SCHEME):
    """Fit every ion of one frame; see the module docstring.

    ``rounds`` and ``width_rounds`` override the configured numbers of
    position and width rounds (the model checks use them to run a fit to
    convergence, and then width rounds past 2 are allowed). ``scheme``
    replaces the width rounds' step rule for the micromotion study.
    """
    ions = list(ions)[:MAX_IONS]
    rounds = cfg.rounds if rounds is None else rounds
    neighbours = find_neighbours(ions, cfg)
    grids, data, valid = window_arrays(ions, windows, cfg)

    params = [initial_params(ion) for ion in ions]
    last = [None] * len(ions)
    history = [[] for _ in ions]
    x_max = cfg.win_width - 1.0
    y_max = cfg.win_height - 1.0

    for round_index in range(rounds):
        previous = [p.copy() for p in params]
        for i, ion in enumerate(ions):
            grid_x, grid_y = grids[i]

            # Subtract the neighbours' models of the previous round
            cleaned = data[i].copy()
            for j in neighbours[i]:
                nx, ny, namp, _ = previous[j]
                cleaned -= namp * gaussian(grid_x, grid_y, nx, ny, cfg.sigma(ions[j].species))

            normal, rhs = normal_equations(cleaned, valid[i], grid_x, grid_y, previous[i],
                                           cfg.sigma(ion.species))
            step, ratio = ldl_solve(normal, rhs)
            if normal[2, 2] < MIN_SHAPE_ENERGY:
                step = None
            if step is None:
                last[i] = (None, None, ratio)
                history[i].append((None, ratio))
                continue

            # Halve the step of a coupled ion from round 2 on
            if round_index > 0 and neighbours[i]:
                step = step / 2.0

            # Clip the position step, then clamp every parameter to its range
            x, y, amplitude, background = previous[i]
            moved = (x + float(np.clip(step[0], -STEP_LIMIT, STEP_LIMIT)),
                     y + float(np.clip(step[1], -STEP_LIMIT, STEP_LIMIT)))
            params[i] = np.array([
                float(np.clip(moved[0], 0.0, x_max)),
                float(np.clip(moved[1], 0.0, y_max)),
                float(np.clip(amplitude + step[2], *AMPLITUDE_RANGE)),
                float(np.clip(background + step[3], *BACKGROUND_RANGE)),
            ])
            last[i] = (tuple(float(v) for v in step), moved, ratio)
            history[i].append((params[i].copy(), ratio))

    motion = width_fit(ions, cfg, neighbours, grids, data, valid, params,
                       cfg.width_rounds if width_rounds is None else width_rounds, scheme)

    threshold = cfg.converge_threshold
    results = []
    for i, ion in enumerate(ions):
        x, y, amplitude, background = params[i]
        step, moved, ratio = last[i] if last[i] is not None else (None, None, np.inf)
        singular = step is None
        converged = (not singular and threshold > 0
                     and max(abs(step[0]), abs(step[1])) < min(threshold, STEP_HELD))
        clipped = (not singular
                   and (abs(step[0]) > STEP_LIMIT or abs(step[1]) > STEP_LIMIT
                        or not 0.0 <= moved[0] <= x_max or not 0.0 <= moved[1] <= y_max))
        results.append(FitResult(
            x=float(x), y=float(y), amplitude=float(amplitude), background=float(background),
            x_q8=to_q8(x), y_q8=to_q8(y),
            converged=bool(converged), clipped=bool(clipped),
            singular=singular, neighbours=list(neighbours[i]), step=step, moved=moved,
            pivot_ratio=float(ratio), history=history[i], motion=motion[i],
        ))
    return results


def width_shift(variance):
    """2^k with 2^k / variance in [1.9, 3.8]."""
    return 2.0 ** np.ceil(np.log2(1.9 * variance))


def window_arrays(ions, windows, cfg):
    """Pixel grids, pixel values in photoelectrons and valid masks of every window."""
    grids = []
    data = []
    valid = []
    for ion, (pix, mask) in zip(ions, windows):
        size = cfg.tmpl_size[ion.species]
        grids.append(window_grid(ion.x, ion.y, size))
        data.append(np.asarray(pix, dtype=np.float64)[:size, :size] / CODE_SCALE)
        valid.append(np.asarray(mask, dtype=bool)[:size, :size])
    return grids, data, valid


def refit_widths(ions, windows, cfg, results, width_rounds=None, scheme=SPEC_WIDTH_SCHEME):
    """Width rounds alone, from the position results of fit_frame; one MotionResult per ion.

    The study uses it to try several step rules on one set of position
    rounds.
    """
    ions = list(ions)[:MAX_IONS]
    grids, data, valid = window_arrays(ions, windows, cfg)
    params = [np.array([r.x, r.y, r.amplitude, r.background]) for r in results]
    return width_fit(ions, cfg, [r.neighbours for r in results], grids, data, valid, params,
                     cfg.width_rounds if width_rounds is None else width_rounds, scheme)


def width_fit(ions, cfg, neighbours, grids, data, valid, position_params, width_rounds, scheme):
    """Width rounds after the position rounds; one MotionResult per ion."""
    estimated = [cfg.estimating(ion.species) and width_rounds > 0 for ion in ions]
    variances = [cfg.sigma(ion.species) ** 2 for ion in ions]
    params = [np.array([v, v, p[2], p[3]]) for v, p in zip(variances, position_params)]
    last = [None] * len(ions)
    clipped = [False] * len(ions)
    singular = [False] * len(ions)
    steps = [[] for _ in ions]
    moves = [[] for _ in ions]
    history = [[] for _ in ions]

    for round_index in range(width_rounds):
        previous = [p.copy() for p in params]
        for i, ion in enumerate(ions):
            if not estimated[i]:
                continue
            grid_x, grid_y = grids[i]
            position = position_params[i][:2]

            # Subtract the neighbours at their widths of the round before
            cleaned = data[i].copy()
            for j in neighbours[i]:
                nsx, nsy, namp, _ = previous[j]
                nx, ny = position_params[j][:2]
                cleaned -= namp * elliptic_gaussian(grid_x, grid_y, nx, ny, nsx, nsy)

            normal, rhs = width_normal_equations(cleaned, valid[i], grid_x, grid_y, position,
                                                 previous[i])
            step, ratio = ldl_solve(normal, rhs)
            if normal[2, 2] < MIN_SHAPE_ENERGY:
                step = None
            if step is None:
                singular[i] = True
                last[i] = (None, None, ratio)
                steps[i].append(None)
                moves[i].append(None)
                history[i].append((None, ratio))
                continue

            if round_index > 0 and (neighbours[i] or not scheme.damp_coupled_only):
                step = step * scheme.damping

            # Clip the width steps, then hold the widths inside the band
            sx, sy, amplitude, background = previous[i]
            low, high = scheme.band(np.sqrt(variances[i]))
            limit = scheme.step_limit
            moved = (sx + float(np.clip(step[0], -limit, limit)),
                     sy + float(np.clip(step[1], -limit, limit)))
            params[i] = np.array([
                float(np.clip(moved[0], low, high)),
                float(np.clip(moved[1], low, high)),
                float(np.clip(amplitude + step[2], *AMPLITUDE_RANGE)),
                float(np.clip(background + step[3], *BACKGROUND_RANGE)),
            ])
            if (abs(step[0]) > limit or abs(step[1]) > limit
                    or not low <= moved[0] <= high or not low <= moved[1] <= high):
                clipped[i] = True
            last[i] = (tuple(float(v) for v in step), moved, ratio)
            steps[i].append(last[i][0])
            moves[i].append(moved)
            history[i].append((params[i].copy(), ratio))

    threshold = cfg.width_threshold
    results = []
    for i, ion in enumerate(ions):
        if not estimated[i]:
            results.append(MotionResult())
            continue
        sx, sy, amplitude, background = params[i]
        step, moved, ratio = last[i]
        base = cfg.baseline(ion.species)
        converged = (step is not None and abs(step[0]) < threshold and abs(step[1]) < threshold)
        results.append(MotionResult(
            estimated=True, converged=bool(converged), clipped=clipped[i], singular=singular[i],
            saturated=window_saturated(grids[i], valid[i], cfg),
            sx=float(sx), sy=float(sy), amplitude=float(amplitude), background=float(background),
            vx=float(sx - base), vy=float(sy - base),
            vx_code=to_q9(sx - base), vy_code=to_q9(sy - base),
            step=step, steps=steps[i], moves=moves[i], moved=moved, pivot_ratio=float(ratio),
            history=history[i],
        ))
    return results


def window_saturated(grid, valid, cfg):
    """True when a window pixel inside the frame window is invalid."""
    grid_x, grid_y = grid
    inside = (grid_x >= 0) & (grid_x < cfg.win_width) & (grid_y >= 0) & (grid_y < cfg.win_height)
    return bool(np.any(inside & ~valid))


def to_q9(value):
    """Signed Q5.9 code of a motion estimate, saturated."""
    return int(np.clip(np.floor(value * MOTION_SCALE + 0.5), *MOTION_CODE_RANGE))


def to_q8(position):
    """Unsigned Q10.8 code of a position already clamped to the window."""
    return int(np.floor(position * Q8 + 0.5))
