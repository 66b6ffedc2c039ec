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
``FIT_CONVERGE`` code and the frame window). The result is one
``FitResult`` per ion in the same order, with the float parameters, the
reported Q10.8 position, the flags and what the flags were decided on.
Only the first 64 ions are fitted, as in the fitter.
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


@dataclass
class FitConfig:
    psf_code: tuple = (24, 24, 24, 24)
    tmpl_size: tuple = (9, 9, 9, 9)
    fit_iters: int = 4
    converge_code: int = 0x10
    win_width: int = 128
    win_height: int = 32

    def sigma(self, species):
        """PSF width in pixels; SH_PSF is unsigned Q4.4 and codes below 8 count as 8."""
        return max(self.psf_code[species], 8) / 16.0

    @property
    def rounds(self):
        return min(max(self.fit_iters, 1), 4)

    @property
    def converge_threshold(self):
        return self.converge_code / Q8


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


def window_grid(x, y, size):
    """Frame-window coordinates of every window pixel (columns, rows)."""
    half = size // 2
    cols = x - half + np.arange(size, dtype=np.float64)
    rows = y - half + np.arange(size, dtype=np.float64)
    return np.meshgrid(cols, rows)


def gaussian(grid_x, grid_y, x, y, sigma):
    """Unit-amplitude Gaussian sampled at pixel centres."""
    return np.exp(-((grid_x - x) ** 2 + (grid_y - y) ** 2) / (2.0 * sigma * sigma))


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
    size = grid_x.shape[0]
    unscaled = np.array([sigma / amplitude, sigma / amplitude, 1.0, 1.0])
    rows_w = (jac_w * unscaled[:, None]).reshape(4, size, size)
    rows_e = residual.reshape(size, size)
    sums = np.zeros(4)
    for r in range(size):
        sums = np.clip(sums + rows_w[:, r, :] @ rows_e[r], *RESIDUAL_SUM_RANGE)
    return jac_w @ jac.T, sums / unscaled


def initial_params(ion):
    return np.array([
        float(ion.x),
        float(ion.y),
        float(np.clip(ion.amplitude / CODE_SCALE, *AMPLITUDE_RANGE)),
        ion.background / CODE_SCALE,
    ])


def fit_frame(ions, windows, cfg, rounds=None):
    """Fit every ion of one frame; see the module docstring.

    ``rounds`` overrides the configured number of rounds (the model checks
    use it to run a fit to convergence).
    """
    ions = list(ions)[:MAX_IONS]
    rounds = cfg.rounds if rounds is None else rounds
    neighbours = find_neighbours(ions, cfg)
    grids = []
    data = []
    valid = []
    for ion, (pix, mask) in zip(ions, windows):
        size = cfg.tmpl_size[ion.species]
        grids.append(window_grid(ion.x, ion.y, size))
        data.append(np.asarray(pix, dtype=np.float64)[:size, :size] / CODE_SCALE)
        valid.append(np.asarray(mask, dtype=bool)[:size, :size])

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
            pivot_ratio=float(ratio), history=history[i],
        ))
    return results


def to_q8(position):
    """Unsigned Q10.8 code of a position already clamped to the window."""
    return int(np.floor(position * Q8 + 0.5))
