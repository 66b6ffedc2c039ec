"""Micromotion scenes, registers and record fields"""

import sys
from dataclasses import dataclass, field

import numpy as np

from .regs import REPO_ROOT

_MODEL = str(REPO_ROOT / "dv" / "model")
if _MODEL not in sys.path:
    sys.path.insert(0, _MODEL)

import frames
import pxt_model as pm

# Exposure phases of the smear, enough to make the arcsine profile smooth at a 1.5 px amplitude
SMEAR_PHASES = 48

# Pixel integration adds 1/12 px^2 to a still ion's squared width
PIXEL_VARIANCE = 1.0 / 12.0


@dataclass
class MotionIon:
    """One ion of a scene: place, brightness, and per-frame amplitude, direction and light."""
    x: float
    y: float
    photons: float
    amplitude: dict = field(default_factory=dict)
    direction: tuple = (1.0, 0.0)
    dark: tuple = ()
    first: int = 0

    def amplitude_in(self, frame):
        return self.amplitude.get(frame, 0.0)

    def shines_in(self, frame):
        return frame >= self.first and frame not in self.dark


def smeared_fractions(ion, frame, sigma, height, width, x, y):
    """Pixel fractions of an ion driven along its direction over the exposure."""
    amplitude = ion.amplitude_in(frame)
    if amplitude == 0.0:
        return frames.pixel_fractions(x, y, sigma, height, width)
    ux, uy = ion.direction
    norm = np.hypot(ux, uy)
    phases = 2.0 * np.pi * (np.arange(SMEAR_PHASES) + 0.5) / SMEAR_PHASES
    total = np.zeros((height, width))
    for offset in amplitude * np.sin(phases):
        total += frames.pixel_fractions(x + offset * ux / norm, y + offset * uy / norm, sigma, height, width)
    return total / SMEAR_PHASES


def render_scene(ions, n_frames, width, height, seed, sigma=1.4, background=6.0, jitter=0.03):
    """Camera frames of the scene and, per frame, the true squared-width growth of each ion."""
    rng = np.random.default_rng(seed)
    images = []
    growth = []
    for number in range(n_frames):
        expected = np.full((height, width), float(background))
        frame_growth = []
        for ion in ions:
            x = ion.x + rng.normal(0.0, jitter)
            y = ion.y + rng.normal(0.0, jitter)
            if not ion.shines_in(number):
                frame_growth.append(None)
                continue
            photons = ion.photons * rng.uniform(0.95, 1.05)
            expected += photons * smeared_fractions(ion, number, sigma, height, width, x, y)
            ux, uy = ion.direction
            norm = np.hypot(ux, uy)
            spread = ion.amplitude_in(number) ** 2 / 2.0
            frame_growth.append((spread * (ux / norm) ** 2, spread * (uy / norm) ** 2))
        electrons = rng.poisson(expected)
        adu = np.rint(frames.CAMERA_OFFSET + frames.CAMERA_GAIN * electrons)
        images.append(np.clip(adu, 0, 65535).astype(np.uint16))
        growth.append(frame_growth)
    return images, growth


def chain_ions(count, width, height, photons=3000.0, margin=12.0):
    spacing = (width - 2 * margin) / max(count - 1, 1)
    return [MotionIon(x=margin + spacing * k, y=height / 2 - 0.5, photons=photons) for k in range(count)]


def q412(value):
    return int(round(value * 4096)) & 0xFFFF


def q69(value):
    return int(round(value * 512)) & 0x7FFF


def motion_registers(rounds=1, enable=0x1, rate=1, limit=0.3, base=None, converge=None):
    """MOTION_* writes: rate and limit are one value for every species or four."""
    rates = rate if isinstance(rate, (tuple, list)) else (rate,) * 4
    limits = limit if isinstance(limit, (tuple, list)) else (limit,) * 4
    writes = [(pm.MOTION_CTRL, rounds & 0x3 | (enable & 0xF) << 8),
              (pm.MOTION_RATE, sum((r & 0xF) << (4 * s) for s, r in enumerate(rates)))]
    writes += [(pm.MOTION_LIMIT_BASE + 4 * s, q69(value)) for s, value in enumerate(limits)]
    if base is not None:
        bases = base if isinstance(base, (tuple, list)) else (base,) * 4
        writes += [(pm.MOTION_BASE_BASE + 4 * s, q412(value)) for s, value in enumerate(bases)]
    if converge is not None:
        writes.append((pm.MOTION_CONVERGE, q412(converge)))
    return writes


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
