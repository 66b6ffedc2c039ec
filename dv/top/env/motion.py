"""Micromotion scenes, registers and record fields"""

import sys
from dataclasses import dataclass, field

import numpy as np

from .regs import REGS, REPO_ROOT

_MODEL = str(REPO_ROOT / "dv" / "model")
if _MODEL not in sys.path:
    sys.path.insert(0, _MODEL)

import frames
import pxt_model as pm

# Pixel integration adds 1/12 px^2 to a still ion's squared width
PIXEL_VARIANCE = 1.0 / 12.0


@dataclass
class MotionIon:
    """One ion of a scene: place, light, width, and per-frame motion amplitude."""
    x: float
    y: float
    photons: float
    sigma: float = frames.SPECIES_SIGMA[0]
    species: int = 0
    amplitude: dict = field(default_factory=dict)
    direction: float = 0.0
    dark: tuple = ()
    path: dict = field(default_factory=dict)

    def amplitude_in(self, frame):
        return self.amplitude.get(frame, 0.0)

    def place_in(self, frame):
        return self.path.get(frame, (self.x, self.y))

    def shines_in(self, frame):
        return frame not in self.dark


def moving(frames_range, amplitude):
    """Amplitude dict for a range of frames."""
    return {frame: amplitude for frame in frames_range}


def render_scene(ions, n_frames, width, height, seed, background=6.0, jitter=0.03):
    """Frames of the scene with the model's moving-ion renderer, and their truths.

    Each truth's notes["motion"] holds the true (vx, vy) growth of every ion."""
    rng = np.random.default_rng(seed)
    images = []
    truths = []
    for number in range(n_frames):
        places = np.array([ion.place_in(number) for ion in ions], dtype=float)
        x = places[:, 0] + rng.normal(0.0, jitter, len(ions))
        y = places[:, 1] + rng.normal(0.0, jitter, len(ions))
        photons = np.array([ion.photons * rng.uniform(0.95, 1.05) if ion.shines_in(number) else 0.0
                            for ion in ions])
        amplitude = np.array([ion.amplitude_in(number) for ion in ions])
        direction = np.array([ion.direction for ion in ions])
        truth = frames.Truth(x=x, y=y, photons=photons, sigma=np.array([ion.sigma for ion in ions]),
                             background=background, motion=amplitude, direction=direction)
        growth_x, growth_y = frames.motion_truth(amplitude, direction)
        truth.notes["motion"] = list(zip(growth_x.tolist(), growth_y.tolist()))
        truth.notes["species"] = [ion.species for ion in ions]
        images.append(frames.render(truth, height, width, rng))
        truths.append(truth)
    return images, truths


def chain_ions(count, width, height, photons=3000.0, margin=12.0, species=None):
    """A chain along x at equal spacing, every ion of species 0 unless species lists them."""
    species = species or (0,) * count
    spacing = (width - 2 * margin) / max(count - 1, 1)
    return [MotionIon(x=margin + spacing * k, y=height / 2 - 0.5, photons=photons,
                      sigma=frames.SPECIES_SIGMA[species[k]], species=species[k]) for k in range(count)]


def q412(value):
    return int(round(value * 4096)) & 0xFFFF


def q69(value):
    return int(round(value * 512)) & 0x7FFF


def per_species(value):
    return tuple(value) if isinstance(value, (tuple, list)) else (value,) * 4


def ctrl_word(rounds, enable):
    return (rounds << REGS.MOTION_CTRL_ROUNDS_SHIFT & REGS.MOTION_CTRL_ROUNDS_MASK
            | enable << REGS.MOTION_CTRL_ENABLE_SHIFT & REGS.MOTION_CTRL_ENABLE_MASK)


def motion_registers(rounds=1, enable=0x1, rate=1, limit=0.4, base=None, converge=None):
    """MOTION_* writes in px^2: rate, limit and base are one value for every species or four.

    base defaults to the still baseline of each synthetic species' width."""
    writes = [(REGS.MOTION_CTRL, ctrl_word(rounds, enable)),
              (REGS.MOTION_RATE, sum((r & REGS.MOTION_RATE_MASK) << REGS.MOTION_RATE_SHIFT(s)
                                     for s, r in enumerate(per_species(rate))))]
    writes += [(REGS.MOTION_LIMIT(s), q69(value)) for s, value in enumerate(per_species(limit))]
    bases = per_species(base) if base is not None else tuple(still_baseline(s) for s in frames.SPECIES_SIGMA)
    writes += [(REGS.MOTION_BASE(s), q412(value)) for s, value in enumerate(bases)]
    if converge is not None:
        writes.append((REGS.MOTION_CONVERGE, q412(converge)))
    return tuple(writes)


def still_baseline(sigma):
    """Baseline that makes a still ion of true width sigma read about 0 px^2."""
    return sigma ** 2 + PIXEL_VARIANCE


def signed14(value):
    value &= 0x3FFF
    return value - 0x4000 if value & 0x2000 else value


@dataclass
class MotionEntry:
    site: int
    x: float
    present: bool
    average: tuple
    frame: tuple
    flags: int
    alarm: int
    reserved: int


def motion_entries(words):
    """Decoded entries of a record, each with its motion word."""
    count = (words[0] >> 32) & 0xFF
    held = (words[0] >> 40) & 0xFF
    entries = []
    for site in range(min(count, held)):
        first, second = words[4 + 2 * site], words[5 + 2 * site]
        motion = words[4 + 2 * count + site]
        entries.append(MotionEntry(
            site=site,
            x=(first & 0x3FFFF) / 256,
            present=bool((second >> 40) & pm.FLAG_PRESENT),
            average=(signed14(motion) / 512, signed14(motion >> 14) / 512),
            frame=(signed14(motion >> 28) / 512, signed14(motion >> 42) / 512),
            flags=(motion >> 56) & 0x1F,
            alarm=(motion >> 61) & 1,
            reserved=motion >> 62,
        ))
    return entries


def entry_near(words, x, reach=3.0):
    """The entry whose position lies within reach of x, or None."""
    near = [entry for entry in motion_entries(words) if abs(entry.x - x) <= reach]
    return min(near, key=lambda entry: abs(entry.x - x)) if near else None


def motion_events(events):
    """(frame, site, rose) of every motion event."""
    return [(event & 0xFFFFFFFF, (event >> 32) & 0x3F, (event >> 38) & 1)
            for event in events if event >> 60 == pm.EV_MOTION]


def log_motion(tb, records, x_positions):
    """Log the entry nearest each x of every record, one line a frame."""
    for _, frame, words in records:
        parts = []
        for x in x_positions:
            entry = entry_near(words, x)
            if entry is None:
                parts.append(f"x {x:.0f}: none")
                continue
            parts.append(f"site {entry.site} avg {entry.average[0]:+.3f},{entry.average[1]:+.3f} "
                         f"now {entry.frame[0]:+.3f},{entry.frame[1]:+.3f} flags {entry.flags:#04x} "
                         f"alarm {entry.alarm}")
        tb.log.info("frame %d: %s", frame, " | ".join(parts))
