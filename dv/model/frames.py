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
    "species": 1107,
    "swap": 1108,
    "crystal_swap": 1109,
    "zigzag": 1110,
    "dark_lost": 1111,
    "motion": 1112,
}

# PSF widths of the synthetic species, far enough apart for the matcher to
# tell them apart at 1,000 photons
SPECIES_SIGMA = (1.2, 2.0, 1.6, 1.4)

CAMERA_OFFSET = 100
CAMERA_GAIN = 1.0
SATURATED_PHOTONS = 3.0e6

# Phases at which a moving ion is sampled over one period of its motion.
# Evenly spaced phases give the arcsine distribution's variance a^2 / 2
# exactly, and 32 keep the samples 0.3 pixel apart at a = 1.5.
MOTION_PHASES = 32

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
    motion: np.ndarray = None
    direction: np.ndarray = None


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


def ion_fractions(x, y, sigma, height, width, motion=0.0, direction=0.0, phases=MOTION_PHASES):
    """Fraction of a moving ion's photons that falls on each pixel.

    The ion moves as x + a sin(phi) cos(direction), y + a sin(phi)
    sin(direction) with a = motion, so its image is the pixel-integrated
    PSF convolved with the arcsine distribution along the direction. It is
    the average of pixel_fractions over evenly spaced phases, and a still
    ion (motion 0) gives pixel_fractions itself.
    """
    if motion == 0.0:
        return pixel_fractions(x, y, sigma, height, width)
    offset = motion * np.sin(2.0 * np.pi * (np.arange(phases) + 0.5) / phases)
    scale = sigma * np.sqrt(2.0)
    x_edges = np.arange(width + 1) - 0.5
    y_edges = np.arange(height + 1) - 0.5
    centres_x = x + offset * np.cos(direction)
    centres_y = y + offset * np.sin(direction)
    x_part = np.diff(0.5 * erf((x_edges[None, :] - centres_x[:, None]) / scale), axis=1)
    y_part = np.diff(0.5 * erf((y_edges[None, :] - centres_y[:, None]) / scale), axis=1)
    return np.einsum("ky,kx->yx", y_part, x_part) / phases


def motion_truth(motion, direction):
    """True growth (vx, vy) of the squared widths, (a^2/2) cos^2 and (a^2/2) sin^2, in px^2."""
    variance = 0.5 * np.asarray(motion, dtype=float) ** 2
    return variance * np.cos(direction) ** 2, variance * np.sin(direction) ** 2


def ion_motions(truth):
    """Motion amplitude and direction of every ion, 0 when the truth has none."""
    shape = np.shape(truth.x)
    motion = np.zeros(shape) if truth.motion is None else truth.motion
    direction = np.zeros(shape) if truth.direction is None else truth.direction
    return (np.broadcast_to(np.asarray(motion, dtype=float), shape),
            np.broadcast_to(np.asarray(direction, dtype=float), shape))


def ion_sigmas(truth):
    """PSF width of every ion: truth.sigma is one width or one per ion."""
    return np.broadcast_to(np.asarray(truth.sigma, dtype=float), np.shape(truth.x))


def expected_photons(truth, height, width):
    image = np.full((height, width), float(truth.background))
    for x, y, photons, sigma, motion, direction in zip(truth.x, truth.y, truth.photons,
                                                       ion_sigmas(truth), *ion_motions(truth)):
        if photons > 0:
            image += photons * ion_fractions(x, y, sigma, height, width, motion, direction)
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


def _scripted(rng, xs, ys, photons, sigmas, height, width, background=None, jitter=0.02,
              motion=None, direction=None):
    """Frames of ions whose positions and photon counts are given per frame."""
    if background is None:
        background = float(rng.uniform(2.0, 20.0))
    frames = []
    truths = []
    for x, y, emitted in zip(xs, ys, photons):
        x = x + rng.normal(0.0, jitter, x.size)
        y = y + rng.normal(0.0, jitter, y.size)
        emitted = emitted * rng.uniform(0.95, 1.05, emitted.size)
        truth = Truth(x=x, y=y, photons=emitted, sigma=np.asarray(sigmas, dtype=float),
                      background=background, motion=motion, direction=direction)
        frames.append(render(truth, height, width, rng))
        truths.append(truth)
    return frames, truths


def _chain_base(rng, n_ions, height, width, margin=12.0):
    spacing = (width - 2 * margin) / max(n_ions - 1, 1)
    base_x = margin + spacing * np.arange(n_ions) + rng.normal(0.0, 0.2, n_ions)
    base_y = height / 2 + rng.normal(0.0, 0.2, n_ions)
    return base_x, base_y


def species_chain(species=(0, 1, 0, 1), n_frames=6, height=32, width=128,
                  seed=SEEDS["species"], photons=(3000.0, 5000.0)):
    """Chain of ions whose PSF width is that of their species."""
    rng = np.random.default_rng(seed)
    species = np.asarray(species)
    base_x, base_y = _chain_base(rng, species.size, height, width)
    level = rng.uniform(photons[0], photons[1], species.size)
    sigmas = [SPECIES_SIGMA[k] for k in species]
    xs = np.tile(base_x, (n_frames, 1))
    ys = np.tile(base_y, (n_frames, 1))
    frames, truths = _scripted(rng, xs, ys, np.tile(level, (n_frames, 1)), sigmas, height, width)
    for truth in truths:
        truth.notes["species"] = species.tolist()
    return frames, truths


def swap_chain(species=(0, 1, 0, 1, 0), pair=1, swap_frame=4, transit=3, n_frames=12,
               offset=0.6, height=32, width=128, seed=SEEDS["swap"], photons=(3000.0, 5000.0),
               swaps=None):
    """Chain in which ions pair and pair + 1 trade places.

    The two ions move along half circles of y amplitude offset over transit
    frames from swap_frame on, so at the middle frame they are 2 * offset
    apart, within one PSF width. swaps, a list of (pair, swap_frame), plants
    several swaps one after another instead; pair counts chain positions at
    the time of that swap."""
    rng = np.random.default_rng(seed)
    species = np.asarray(species)
    base_x, base_y = _chain_base(rng, species.size, height, width)
    level = rng.uniform(photons[0], photons[1], species.size)
    sigmas = np.array([SPECIES_SIGMA[k] for k in species])
    swaps = [(pair, swap_frame)] if swaps is None else list(swaps)

    # Ion at each chain position, and the positions over time
    at = np.arange(species.size)
    xs = np.tile(base_x, (n_frames, 1))
    ys = np.tile(base_y, (n_frames, 1))
    orders = []
    for t in range(n_frames):
        for left, first in swaps:
            step = min(max(t - first + 1, 0), transit + 1) / (transit + 1)
            if 0 < step < 1:
                a, b = at[left], at[left + 1]
                xs[t, a] = base_x[left] + step * (base_x[left + 1] - base_x[left])
                xs[t, b] = base_x[left + 1] - step * (base_x[left + 1] - base_x[left])
                ys[t, a] = base_y[left] + offset * np.sin(np.pi * step)
                ys[t, b] = base_y[left + 1] - offset * np.sin(np.pi * step)
            if t == first + transit:
                at[left], at[left + 1] = at[left + 1], at[left]
        for position, ion in enumerate(at):
            if not any(0 < min(max(t - first + 1, 0), transit + 1) / (transit + 1) < 1
                       and ion in (at[left], at[left + 1]) for left, first in swaps):
                xs[t, ion] = base_x[position]
                ys[t, ion] = base_y[position]
        orders.append(species[at].tolist())
    frames, truths = _scripted(rng, xs, ys, np.tile(level, (n_frames, 1)), sigmas, height, width)
    for t, truth in enumerate(truths):
        truth.notes["species"] = orders[t]
        truth.notes["swaps"] = (swaps, transit)
    return frames, truths


def crystal_swap(rows=2, columns=3, species=(0, 1, 0, 1, 0, 1), pair=(1, 2), swap_frame=4,
                 transit=2, n_frames=10, height=32, width=96, seed=SEEDS["crystal_swap"]):
    """Zig-zag crystal in which the ions of pair trade places along a straight path."""
    rng = np.random.default_rng(seed)
    spacing = 8.0
    grid_x, grid_y = np.meshgrid(np.arange(columns), np.arange(rows))
    base_x = width / 2 + spacing * (grid_x - (columns - 1) / 2) + 0.5 * spacing * (grid_y % 2)
    base_y = height / 2 + spacing * (grid_y - (rows - 1) / 2)
    base_x = base_x.ravel() + rng.normal(0.0, 0.2, base_x.size)
    base_y = base_y.ravel() + rng.normal(0.0, 0.2, base_y.size)
    species = np.asarray(species)[:base_x.size]
    level = rng.uniform(3000.0, 5000.0, base_x.size)
    sigmas = [SPECIES_SIGMA[k] for k in species]
    xs = np.tile(base_x, (n_frames, 1))
    ys = np.tile(base_y, (n_frames, 1))
    a, b = pair
    for t in range(n_frames):
        step = min(max(t - swap_frame + 1, 0), transit + 1) / (transit + 1)
        xs[t, a] = base_x[a] + step * (base_x[b] - base_x[a])
        ys[t, a] = base_y[a] + step * (base_y[b] - base_y[a])
        xs[t, b] = base_x[b] + step * (base_x[a] - base_x[b])
        ys[t, b] = base_y[b] + step * (base_y[a] - base_y[b])
    frames, truths = _scripted(rng, xs, ys, np.tile(level, (n_frames, 1)), sigmas, height, width)
    for t, truth in enumerate(truths):
        truth.notes["species"] = species.tolist()
        truth.notes["swap"] = (a, b, swap_frame, transit)
    return frames, truths


def zigzag_transition(species=(0, 1, 0, 1, 0, 1), pair=2, start_frame=3, transit=4,
                      n_frames=10, amplitude=3.0, height=32, width=128, seed=SEEDS["zigzag"]):
    """Linear chain that opens into a zig-zag.

    While the zig-zag opens, ions pair and pair + 1 close in x to about
    0.8 of the smaller PSF width at the middle of the transition."""
    rng = np.random.default_rng(seed)
    species = np.asarray(species)
    base_x, base_y = _chain_base(rng, species.size, height, width)
    level = rng.uniform(3000.0, 5000.0, species.size)
    sigmas = [SPECIES_SIGMA[k] for k in species]
    sign = np.where(np.arange(species.size) % 2 == 0, 1.0, -1.0)
    close = 0.8 * min(sigmas[pair], sigmas[pair + 1])
    xs = np.tile(base_x, (n_frames, 1))
    ys = np.tile(base_y, (n_frames, 1))
    gap = base_x[pair + 1] - base_x[pair]
    middle = 0.5 * (base_x[pair] + base_x[pair + 1])
    for t in range(n_frames):
        step = min(max(t - start_frame + 1, 0), transit + 1) / (transit + 1)
        ys[t] = base_y + sign * amplitude * step
        squeeze = np.sin(np.pi * step)
        half = 0.5 * (gap - squeeze * (gap - close))
        xs[t, pair] = middle - half
        xs[t, pair + 1] = middle + half
    frames, truths = _scripted(rng, xs, ys, np.tile(level, (n_frames, 1)), sigmas, height, width)
    for truth in truths:
        truth.notes["species"] = species.tolist()
    return frames, truths


def dark_beside_lost(species=(0, 1, 0, 1, 0), dark_index=2, dark_frames=(5, 7),
                     lost_index=1, lost_from=5, n_frames=12, height=32, width=128,
                     seed=SEEDS["dark_lost"]):
    """Ion dark_index coasts through dark_frames while its neighbour lost_index goes dark for good."""
    rng = np.random.default_rng(seed)
    species = np.asarray(species)
    base_x, base_y = _chain_base(rng, species.size, height, width)
    level = rng.uniform(3000.0, 5000.0, species.size)
    sigmas = [SPECIES_SIGMA[k] for k in species]
    photons = np.tile(level, (n_frames, 1))
    first, last = dark_frames
    photons[first:last, dark_index] = 0.0
    photons[lost_from:, lost_index] = 0.0
    xs = np.tile(base_x, (n_frames, 1))
    ys = np.tile(base_y, (n_frames, 1))
    frames, truths = _scripted(rng, xs, ys, photons, sigmas, height, width)
    for t, truth in enumerate(truths):
        truth.notes["species"] = species.tolist()
        truth.notes["dark"] = [k for k in range(species.size) if photons[t, k] == 0.0]
    return frames, truths


def micromotion_chain(species=(0, 1, 0, 1, 0, 1), moving=(1, 4), amplitude=1.0,
                      direction=np.pi / 6, n_frames=24, height=32, width=128,
                      seed=SEEDS["motion"], photons=(4000.0, 5000.0), background=None):
    """Chain in which the ions listed in moving have micromotion, the rest are still.

    amplitude and direction (radians from the x axis towards +y) are one
    value for every moving ion or one per ion of moving. notes["motion"]
    holds the true (vx, vy) of every ion in px^2."""
    rng = np.random.default_rng(seed)
    species = np.asarray(species)
    base_x, base_y = _chain_base(rng, species.size, height, width)
    level = rng.uniform(photons[0], photons[1], species.size)
    sigmas = [SPECIES_SIGMA[k] for k in species]
    motion = np.zeros(species.size)
    angle = np.zeros(species.size)
    motion[list(moving)] = amplitude
    angle[list(moving)] = direction
    xs = np.tile(base_x, (n_frames, 1))
    ys = np.tile(base_y, (n_frames, 1))
    frames, truths = _scripted(rng, xs, ys, np.tile(level, (n_frames, 1)), sigmas, height, width,
                               background=background, motion=motion, direction=angle)
    true_x, true_y = motion_truth(motion, angle)
    for truth in truths:
        truth.notes["species"] = species.tolist()
        truth.notes["motion"] = list(zip(true_x.tolist(), true_y.tolist()))
    return frames, truths


def template_coefficients(size, sigma, peak=0x4000):
    """Template of a Gaussian PSF as signed 16-bit coefficients, size x size."""
    r = np.arange(size) - size // 2
    shape = np.exp(-(r[:, None] ** 2 + r[None, :] ** 2) / (2.0 * sigma * sigma))
    return np.rint(peak * shape).astype(np.int64)


def psf_code(sigma):
    """Nearest unsigned Q4.4 code of a PSF width."""
    return int(np.clip(np.rint(sigma * 16.0), 0, 255))


SCENES = {
    "chain": linear_chain,
    "crystal": crystal_2d,
    "dark": dark_ion,
    "close_pair": close_pair,
    "edge": edge_ion,
    "saturated": saturated,
    "species": species_chain,
    "swap": swap_chain,
    "crystal_swap": crystal_swap,
    "zigzag": zigzag_transition,
    "dark_lost": dark_beside_lost,
    "motion": micromotion_chain,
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
