# Synthetic camera frames

from dataclasses import dataclass, field

import numpy as np
from scipy.special import erf

SEEDS = {
    "chain": 1101,
    "crystal": 1102,
    "dark": 1103,
    "close_pair": 1104,
    "edge": 1105,
    "saturated": 1106,
}

CAMERA_OFFSET = 100
CAMERA_GAIN = 1.0
SATURATED_PHOTONS = 3.0e6

# Register values that suit these scenes: unit gain and a threshold of
# about ten times the filtered background noise
SCENE_SETUP = {
    "cal_offset": CAMERA_OFFSET,
    "cal_gain": 0x1000,
    "det_box": 15,
    "det_taps": 0x060F1B22,
    "det_threshold": 48,
}


@dataclass
class Truth:
    x: np.ndarray
    y: np.ndarray
    photons: np.ndarray
    sigma: float
    background: float
    notes: dict = field(default_factory=dict)


def pixel_fractions(x, y, sigma, height, width):
    """Fraction of an ion's photons that falls on each pixel.

    Pixel (px, py) covers px - 0.5 to px + 0.5 in x, so an ion at integer
    coordinates is centred on a pixel.
    """
    scale = sigma * np.sqrt(2.0)
    x_edges = np.arange(width + 1) - 0.5
    y_edges = np.arange(height + 1) - 0.5
    x_part = np.diff(0.5 * erf((x_edges - x) / scale))
    y_part = np.diff(0.5 * erf((y_edges - y) / scale))
    return np.outer(y_part, x_part)


def expected_photons(truth, height, width):
    image = np.full((height, width), float(truth.background))
    for x, y, photons in zip(truth.x, truth.y, truth.photons):
        if photons > 0:
            image += photons * pixel_fractions(x, y, truth.sigma, height, width)
    return image


def render(truth, height, width, rng, offset=CAMERA_OFFSET, gain=CAMERA_GAIN):
    electrons = rng.poisson(expected_photons(truth, height, width))
    adu = np.rint(offset + gain * electrons)
    return np.clip(adu, 0, 65535).astype(np.uint16)


def _sequence(rng, base_x, base_y, photons, n_frames, height, width,
              drift=0.05, jitter=0.08, sigma=None, background=None):
    if sigma is None:
        sigma = float(rng.uniform(1.2, 2.0))
    if background is None:
        background = float(rng.uniform(2.0, 20.0))
    frames = []
    truths = []
    for t in range(n_frames):
        # Move the whole crystal, then jitter each ion
        x = base_x + drift * t + rng.normal(0.0, jitter, base_x.size)
        y = base_y + rng.normal(0.0, jitter, base_y.size)
        scale = rng.uniform(0.9, 1.1, photons.shape[1])
        truth = Truth(x=x, y=y, photons=photons[t] * scale, sigma=sigma,
                      background=background)
        frames.append(render(truth, height, width, rng))
        truths.append(truth)
    return frames, truths


def linear_chain(n_ions=8, n_frames=8, height=32, width=128,
                 seed=SEEDS["chain"], drift=0.05):
    """Chain of n_ions along x at roughly equal spacing."""
    rng = np.random.default_rng(seed)
    margin = 10.0
    spacing = (width - 2 * margin) / max(n_ions - 1, 1)
    base_x = margin + spacing * np.arange(n_ions) + rng.normal(0.0, 0.3, n_ions)
    base_y = height / 2 + rng.normal(0.0, 0.3, n_ions)
    photons = np.tile(rng.uniform(500.0, 5000.0, n_ions), (n_frames, 1))
    return _sequence(rng, base_x, base_y, photons, n_frames, height, width,
                     drift=drift)


def crystal_2d(rows=2, columns=3, n_frames=8, height=32, width=128,
               seed=SEEDS["crystal"]):
    """Small zig-zag crystal of rows x columns ions."""
    rng = np.random.default_rng(seed)
    spacing = 7.0
    grid_x, grid_y = np.meshgrid(np.arange(columns), np.arange(rows))
    base_x = width / 2 + spacing * (grid_x - (columns - 1) / 2) + 0.5 * spacing * (grid_y % 2)
    base_y = height / 2 + spacing * (grid_y - (rows - 1) / 2)
    base_x = base_x.ravel() + rng.normal(0.0, 0.2, base_x.size)
    base_y = base_y.ravel() + rng.normal(0.0, 0.2, base_y.size)
    photons = np.tile(rng.uniform(500.0, 5000.0, base_x.size), (n_frames, 1))
    return _sequence(rng, base_x, base_y, photons, n_frames, height, width,
                     drift=0.0)


def dark_ion(n_ions=5, n_frames=10, dark_ion_index=2, dark_frames=(3, 8),
             height=32, width=128, seed=SEEDS["dark"]):
    """Chain in which one ion emits no photons for frames first..last-1."""
    rng = np.random.default_rng(seed)
    margin = 12.0
    spacing = (width - 2 * margin) / max(n_ions - 1, 1)
    base_x = margin + spacing * np.arange(n_ions)
    base_y = np.full(n_ions, height / 2)
    photons = np.tile(rng.uniform(1500.0, 5000.0, n_ions), (n_frames, 1))
    first, last = dark_frames
    photons[first:last, dark_ion_index] = 0.0
    frames, truths = _sequence(rng, base_x, base_y, photons, n_frames,
                               height, width, drift=0.0)
    for t, truth in enumerate(truths):
        truth.notes["dark"] = [dark_ion_index] if first <= t < last else []
    return frames, truths


def close_pair(separation=None, n_frames=4, height=32, width=64,
               seed=SEEDS["close_pair"]):
    """Two ions closer than one PSF width, plus an isolated reference ion."""
    rng = np.random.default_rng(seed)
    sigma = float(rng.uniform(1.2, 2.0))
    if separation is None:
        separation = 0.8 * sigma
    base_x = np.array([width / 2 - separation / 2, width / 2 + separation / 2,
                       width - 10.0])
    base_y = np.full(3, height / 2)
    photons = np.tile(rng.uniform(2000.0, 5000.0, 3), (n_frames, 1))
    frames, truths = _sequence(rng, base_x, base_y, photons, n_frames,
                               height, width, drift=0.0, jitter=0.02,
                               sigma=sigma)
    for truth in truths:
        truth.notes["separation"] = separation
    return frames, truths


def edge_ion(n_frames=4, height=32, width=64, seed=SEEDS["edge"]):
    """Ions on the left edge, the right edge and a corner of the window."""
    rng = np.random.default_rng(seed)
    base_x = np.array([0.3, width / 2, width - 1.2, width - 0.8])
    base_y = np.array([height / 2, height / 2, 5.0, height - 0.6])
    photons = np.tile(rng.uniform(2000.0, 5000.0, 4), (n_frames, 1))
    return _sequence(rng, base_x, base_y, photons, n_frames, height, width,
                     drift=0.0, jitter=0.02)


def saturated(n_ions=4, bright=(1,), n_frames=4, height=32, width=96,
              seed=SEEDS["saturated"]):
    """Chain in which the listed ions are bright enough to clip at 65535."""
    rng = np.random.default_rng(seed)
    margin = 12.0
    spacing = (width - 2 * margin) / max(n_ions - 1, 1)
    base_x = margin + spacing * np.arange(n_ions)
    base_y = np.full(n_ions, height / 2)
    photons = np.tile(rng.uniform(500.0, 5000.0, n_ions), (n_frames, 1))
    photons[:, list(bright)] = SATURATED_PHOTONS
    frames, truths = _sequence(rng, base_x, base_y, photons, n_frames,
                               height, width, drift=0.0, jitter=0.02)
    for truth in truths:
        truth.notes["saturated"] = list(bright)
    return frames, truths


SCENES = {
    "chain": linear_chain,
    "crystal": crystal_2d,
    "dark": dark_ion,
    "close_pair": close_pair,
    "edge": edge_ion,
    "saturated": saturated,
}


def make_scene(name, **options):
    """Frames (uint16 arrays, height x width) and their ground truth."""
    return SCENES[name](**options)


def frame_beats(frame):
    """Pixel beats of one well-formed frame as rows (tdata, tuser, tlast)."""
    height, width = frame.shape
    beats = np.zeros((height * width, 3), dtype=np.int64)
    beats[:, 0] = np.asarray(frame, dtype=np.int64).ravel()
    beats[0, 1] = 1
    beats[width - 1::width, 2] = 1
    return beats


def malformed_beats(frame, cause, line=1, column=5):
    """Beats of a frame broken by one cause.

    short_line and long_line move the tlast of the given line. missing_start
    clears tuser. sof_mid_line and line_count return the frame cut at the
    given line and column (line_count cuts at column 0), so the start of
    the frame that follows aborts it.
    """
    height, width = frame.shape
    beats = frame_beats(frame)
    end = line * width + width - 1
    if cause == "short_line":
        beats[line * width + column, 2] = 1
        return beats
    if cause == "long_line":
        beats[end, 2] = 0
        return beats
    if cause == "missing_start":
        beats[0, 1] = 0
        return beats
    if cause == "sof_mid_line":
        return beats[:line * width + column]
    if cause == "line_count":
        return beats[:line * width]
    raise ValueError(f"unknown cause {cause}")
