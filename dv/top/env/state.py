"""State discriminator registers, readout scenes and record fields"""

import numpy as np
import state_model as sm

from .regs import REGS
from .scene import frames

SPECIES = 4
KIND_STATE_REPORT = 6
NEVER_LOST = 0xFFFFFFFF


def state_registers(enable=0x1, aperture=9, weight=0x70, rate=2, dark=0, bright=0x640, band=(0x100, 0x3E80)):
    """Writes of every STATE_* register; per-species fields take one value or four."""
    def four(value):
        return tuple(value) if isinstance(value, (tuple, list)) else (value,) * SPECIES

    aperture, weight, rate = four(aperture), four(weight), four(rate)
    dark, bright = four(dark), four(bright)
    bands = tuple(band) if isinstance(band[0], (tuple, list)) else (tuple(band),) * SPECIES
    writes = [
        (REGS.STATE_APERTURE, sum(a << REGS.STATE_APERTURE_SHIFT(n) for n, a in enumerate(aperture))),
        (REGS.STATE_WEIGHT, sum(w << REGS.STATE_WEIGHT_SHIFT(n) for n, w in enumerate(weight))),
        (REGS.STATE_RATE, sum(k << REGS.STATE_RATE_SHIFT(n) for n, k in enumerate(rate))),
    ]
    for n in range(SPECIES):
        writes.append((REGS.STATE_DARK(n), dark[n] & REGS.STATE_LEVEL_MASK))
        writes.append((REGS.STATE_BRIGHT(n), bright[n] & REGS.STATE_LEVEL_MASK))
        low, high = bands[n]
        assert 0 <= low <= 0xFFFF and 0 <= high <= 0xFFFF, f"band {low:#x} to {high:#x} of species {n} past 16 bits"
        writes.append((REGS.STATE_BAND(n), low << REGS.STATE_BAND_LO_SHIFT | high << REGS.STATE_BAND_HI_SHIFT))
    writes.append((REGS.STATE_ENABLE, enable))
    return tuple(writes)


def expected_levels(photons, background, sigma, side, error=(0.0, 0.0)):
    """Dark and bright levels in Q15.4 for an ion centred in an aperture, each off by a factor."""
    fraction = frames.pixel_fractions(side // 2, side // 2, sigma, side, side).sum()
    dark = background * side * side
    bright = dark + photons * fraction
    return int(round(16 * dark * (1.0 + error[0]))), int(round(16 * bright * (1.0 + error[1])))


def readout_frames(x, y, count, width, height, seed, tracking=3, photons=(1500.0, 4000.0), background=(2.0, 10.0),
                   sigma=1.5, bright_probability=0.5, extra_photons=None, jitter=0.05, readout=None):
    """Frames of ions at x, y: all bright for the tracking frames, then each ion bright or dark at random.

    readout gives the range of photons of a bright ion after the tracking
    frames (photons by default). Weak ions put the counts near the
    thresholds, so that a wrong level shows in the state bits. extra_photons
    maps an ion to the photons it has whenever it is bright, in place of its
    draws. Returns the frames, the states (frames x ions) and the background."""
    rng = np.random.default_rng(seed)
    x, y = np.asarray(x, dtype=float), np.asarray(y, dtype=float)
    level = rng.uniform(*photons, x.size)
    weak = rng.uniform(*(readout or photons), x.size)
    for ion, value in (extra_photons or {}).items():
        level[ion] = weak[ion] = value
    bg = float(rng.uniform(*background))
    states = rng.random((count, x.size)) < bright_probability
    states[:tracking] = True
    images = []
    for number in range(count):
        bright = level if number < tracking else weak
        truth = frames.Truth(x=x + rng.normal(0.0, jitter, x.size), y=y + rng.normal(0.0, jitter, y.size),
                             photons=np.where(states[number], bright, 0.0), sigma=sigma, background=bg)
        images.append(frames.render(truth, height, width, rng))
    return images, states, bg


def gate_registers(sites, gate=0x40):
    """Gates of the first sites, so that a noise candidate near a dark ion's track is not matched to it."""
    return tuple((REGS.GATE(n), gate) for n in range(sites))


def chain_positions(ions, width, height, margin=10.0):
    spacing = (width - 2 * margin) / max(ions - 1, 1)
    return margin + spacing * np.arange(ions), np.full(ions, height / 2)


def entry_state(word):
    """(count, bright, discriminated, clipped, saturated) of record entry word 0."""
    count = (word >> 18) & 0x3FFF
    count -= (count & 0x2000) << 1
    return count, (word >> 50) & 1, (word >> 51) & 1, (word >> 52) & 1, (word >> 53) & 1


def state_summary(records):
    """Totals of the state fields over the entries of records (slot, frame, words)."""
    totals = {"discriminated": 0, "bright": 0, "dark": 0, "clipped": 0, "saturated": 0}
    for _, _, words in records:
        for word in sm.entry_words(words):
            _, bright, disc, clipped, saturated = entry_state(word)
            if not disc:
                continue
            totals["discriminated"] += 1
            totals["bright" if bright else "dark"] += 1
            totals["clipped"] += clipped
            totals["saturated"] += saturated
    return totals


def report_events(events):
    return [event for event in events if event >> 60 == KIND_STATE_REPORT]
