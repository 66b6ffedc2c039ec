"""Synthetic fit windows"""

from dataclasses import dataclass, field

import numpy as np

import frames
from fit_model import FitConfig, FitIon

CODE_MAX = 0x7FFF
CODE_MIN = -0x8000
FLAG_HIGH = 0x7FFF
FLAG_LOW = -0x8000
SCORE_NONE = 0x8000
MAX_SIZE = 9


@dataclass
class Scene:
    width: int
    height: int
    cfg: FitConfig
    species_count: int
    codes: np.ndarray
    truth_x: np.ndarray
    truth_y: np.ndarray
    photons: np.ndarray
    species: np.ndarray
    sigma_true: tuple
    background: float
    ions: list = field(default_factory=list)
    windows: list = field(default_factory=list)
    notes: dict = field(default_factory=dict)


def psf_code(sigma):
    """Nearest SH_PSF code (unsigned Q4.4) to a width in pixels."""
    return int(np.clip(np.floor(sigma * 16.0 + 0.5), 1, 255))


def render_codes(rng, width, height, xs, ys, photons, sigmas, background, motion=None,
                 direction=None):
    """Poisson image of the ions in Q12.4 codes; saturated pixels get FLAG_HIGH.

    ``motion`` and ``direction`` give each ion's micromotion amplitude in
    pixels and its direction in radians from the x axis.
    """
    expected = np.full((height, width), float(background))
    if motion is None:
        for x, y, count, sigma in zip(xs, ys, photons, sigmas):
            expected += count * frames.pixel_fractions(x, y, sigma, height, width)
    else:
        for x, y, count, sigma, amplitude, angle in zip(xs, ys, photons, sigmas, motion,
                                                        direction):
            expected += count * frames.ion_fractions(x, y, sigma, height, width,
                                                     float(amplitude), float(angle))
    electrons = rng.poisson(expected).astype(np.int64)
    codes = electrons * 16
    return np.where(codes > CODE_MAX - 1, FLAG_HIGH, codes)


def is_flagged(code):
    return code == FLAG_HIGH or code == FLAG_LOW


def cut_window(codes, cx, cy, size):
    """Window rows as the matcher sends them: (pix, valid), MAX_SIZE square."""
    height, width = codes.shape
    pix = np.zeros((MAX_SIZE, MAX_SIZE), dtype=np.int64)
    valid = np.zeros((MAX_SIZE, MAX_SIZE), dtype=bool)
    half = size // 2
    for r in range(size):
        fy = cy - half + r
        if not 0 <= fy < height:
            continue
        for c in range(size):
            fx = cx - half + c
            if not 0 <= fx < width:
                continue
            code = int(codes[fy, fx])
            if is_flagged(code):
                continue
            pix[r, c] = code
            valid[r, c] = True
    return pix, valid


def saturate16(value):
    return int(np.clip(value, CODE_MIN, CODE_MAX))


def random_scores(rng, species, species_count):
    """Scores (Q1.15 patterns) with the given best species, its score and margin."""
    scores = [SCORE_NONE] * 4
    values = sorted(rng.integers(-0x2000, 0x7FFF, species_count).tolist(), reverse=True)
    others = [s for s in range(species_count) if s != species]
    scores[species] = values[0] & 0xFFFF
    for s, value in zip(others, values[1:]):
        scores[s] = value & 0xFFFF
    runner_up = values[1] if species_count > 1 else -0x8000
    margin = min(values[0] - runner_up, 0x7FFF)
    return tuple(scores), values[0], margin


def window_centre(x, y, width, height):
    """Rounded true position, kept inside the frame window."""
    cx = int(np.clip(np.floor(x + 0.5), 0, width - 1))
    cy = int(np.clip(np.floor(y + 0.5), 0, height - 1))
    return cx, cy


def make_scene(rng, width, height, xs, ys, photons, species, sigma_true, background,
               fit_iters=4, converge_code=0x10, sizes=(9, 9, 9, 9), species_count=None,
               centres=None, saturate=None, motion=None, direction=None, psf_codes=None):
    """One frame with its ions, windows and initial estimates.

    ``sigma_true`` gives the drawn width of each species. The configuration
    carries the nearest Q4.4 code of it, or ``psf_codes`` when given.
    ``centres`` overrides the window centres, ``saturate`` lists pixels
    (x, y) forced to the high flag, and ``motion`` and ``direction`` move
    the ions as ``render_codes`` describes.
    """
    xs = np.asarray(xs, dtype=np.float64)
    ys = np.asarray(ys, dtype=np.float64)
    photons = np.asarray(photons, dtype=np.float64)
    species = np.asarray(species, dtype=np.int64)
    if species_count is None:
        species_count = int(species.max()) + 1 if species.size else 1
    sigma_true = tuple(sigma_true) + (sigma_true[-1],) * (4 - len(sigma_true))
    if motion is not None:
        motion = np.broadcast_to(np.asarray(motion, dtype=np.float64), xs.shape)
        direction = np.broadcast_to(np.asarray(0.0 if direction is None else direction,
                                               dtype=np.float64), xs.shape)
    cfg = FitConfig(
        psf_code=tuple(psf_codes) if psf_codes else tuple(psf_code(s) for s in sigma_true),
        tmpl_size=tuple(sizes),
        fit_iters=fit_iters,
        converge_code=converge_code,
        win_width=width,
        win_height=height,
    )
    codes = render_codes(rng, width, height, xs, ys, photons,
                         [sigma_true[s] for s in species], background, motion, direction)
    for px, py in saturate or []:
        codes[py, px] = FLAG_HIGH

    scene = Scene(width=width, height=height, cfg=cfg, species_count=species_count,
                  codes=codes, truth_x=xs, truth_y=ys, photons=photons, species=species,
                  sigma_true=sigma_true, background=float(background))
    if motion is not None:
        scene.notes["motion"] = list(zip(*frames.motion_truth(motion, direction)))
    for i in range(xs.size):
        if centres is not None:
            cx, cy = centres[i]
        else:
            cx, cy = window_centre(xs[i], ys[i], width, height)
        s = int(species[i])
        bg_code = int(np.floor(16.0 * rng.normal(background, 0.1 * background + 0.5) + 0.5))
        centre = int(codes[cy, cx])
        amplitude = 0 if is_flagged(centre) else saturate16(centre - bg_code)
        scores, best, margin = random_scores(rng, s, species_count)
        scene.ions.append(FitIon(species=s, x=cx, y=cy, amplitude=amplitude,
                                 background=saturate16(bg_code), scores=scores,
                                 best_score=best & 0xFFFF, margin=margin))
        scene.windows.append(cut_window(codes, cx, cy, sizes[s]))
    return scene


def chain(rng, n_ions, spacing_widths, sigma, photons, background, width=None, height=24,
          jitter=0.3, **options):
    """Ions along x at a spacing of spacing_widths PSF widths."""
    spacing = spacing_widths * sigma
    if width is None:
        width = int(np.ceil(spacing * (n_ions - 1) + 24))
    start = (width - spacing * (n_ions - 1)) / 2.0
    xs = start + spacing * np.arange(n_ions) + rng.uniform(-jitter, jitter, n_ions)
    ys = height / 2.0 + rng.uniform(-jitter, jitter, n_ions)
    counts = np.full(n_ions, float(photons)) if np.isscalar(photons) else photons
    return make_scene(rng, width, height, xs, ys, counts, np.zeros(n_ions, dtype=int),
                      (sigma,), background, **options)


def grid_scene(rng, width, height, pitch, sigma, photons, background, **options):
    """Ions on a jittered grid filling the window, sub-pixel positions uniform."""
    xs = []
    ys = []
    for gy in np.arange(pitch / 2.0, height - pitch / 2.0 + 1e-9, pitch):
        for gx in np.arange(pitch / 2.0, width - pitch / 2.0 + 1e-9, pitch):
            xs.append(gx + rng.uniform(-1.0, 1.0))
            ys.append(gy + rng.uniform(-1.0, 1.0))
    n_ions = len(xs)
    counts = np.full(n_ions, float(photons))
    return make_scene(rng, width, height, xs, ys, counts, np.zeros(n_ions, dtype=int),
                      (sigma,), background, **options)


def saturation_scene(rng, neighbours=5, sigma=1.2, fit_iters=2):
    """An ion with several neighbours on one pixel whose amplitudes run to A_max in round 1.

    Every neighbour's window has a flagged core and a bright ring two to
    three pixels out, so its first step drives the amplitude to the clamp.
    From round 2 on the neighbour models then pile up far beyond the
    residual range on the one pixel of the ion's window that they share.
    """
    width, height = 40, 24
    scene = make_scene(rng, width, height, [14.0], [12.0], [3000], [0], (sigma,), 5,
                       fit_iters=fit_iters)
    cx, cy = 16, 12
    half = MAX_SIZE // 2
    offsets = np.arange(MAX_SIZE) - half
    radius = np.hypot(offsets[None, :], offsets[:, None])
    ring = (radius >= 1.9) & (radius <= 3.2)
    pix = np.where(ring, CODE_MAX - 1, 0).astype(np.int64)
    valid = radius > 1.5
    for _ in range(neighbours):
        scene.ions.append(FitIon(species=0, x=cx, y=cy, amplitude=0, background=0,
                                 scores=scene.ions[0].scores, best_score=scene.ions[0].best_score,
                                 margin=scene.ions[0].margin))
        scene.windows.append((pix.copy(), valid.copy()))
    count = neighbours + 1
    scene.truth_x = np.concatenate([scene.truth_x, np.full(neighbours, float(cx))])
    scene.truth_y = np.concatenate([scene.truth_y, np.full(neighbours, float(cy))])
    scene.photons = np.concatenate([scene.photons, np.zeros(neighbours)])
    scene.species = np.zeros(count, dtype=np.int64)
    return scene


def crystal(rng, columns, rows, spacing_widths, sigma, photons, background, jitter=0.2,
            margin=12, **options):
    """Triangular lattice at a spacing of spacing_widths PSF widths, odd rows shifted by half."""
    pitch = spacing_widths * sigma
    xs = np.array([pitch * (c + 0.5 * (r % 2)) for r in range(rows) for c in range(columns)])
    ys = np.array([pitch * np.sqrt(3.0) / 2.0 * r for r in range(rows) for _ in range(columns)])
    width = int(np.ceil(xs.max() + 2 * margin))
    height = int(np.ceil(ys.max() + 2 * margin))
    xs = xs + margin + rng.uniform(0.0, 1.0) + rng.uniform(-jitter, jitter, xs.size)
    ys = ys + margin + rng.uniform(0.0, 1.0) + rng.uniform(-jitter, jitter, ys.size)
    counts = np.full(xs.size, float(photons)) if np.isscalar(photons) else photons
    return make_scene(rng, width, height, xs, ys, counts, np.zeros(xs.size, dtype=int),
                      (sigma,), background, **options)
