"""Frames, candidates and templates for the matcher tests."""

import numpy as np

import match_model as mm
from pxt_model import detect

DET_TAPS = (64, 48, 24, 8)
SPECIES_SIGMA = (1.2, 1.5, 1.8, 2.2)


def spot_codes(height, width, ions, rng, sky=10.0, saturate=None):
    """Stored codes (Q12.4) of Gaussian ions on a Poisson sky.

    ions holds (x, y, sigma, photons). Pixels of a saturating ion whose
    expected count exceeds `saturate` photoelectrons take the code 0x7FFF."""
    yy, xx = np.mgrid[0:height, 0:width]
    expected = np.full((height, width), float(sky))
    for x, y, sigma, photons in ions:
        spot = np.exp(-((xx - x) ** 2 + (yy - y) ** 2) / (2.0 * sigma * sigma))
        expected += photons * spot / (2.0 * np.pi * sigma * sigma)
    counts = rng.poisson(expected).astype(np.int64) * 16
    codes = np.clip(counts, -32767, 32766)
    if saturate is not None:
        codes = np.where(expected > saturate, mm.FLAG_HIGH, codes)
    return codes.astype(np.int16)


def candidates_of(codes, threshold=150, box_width=7):
    cands, _ = detect(codes, box_width, DET_TAPS, threshold)
    return cands


def gaussian_set(sizes, peak=16000, offset=0):
    """Four species templates: Gaussians of the species widths, minus an offset."""
    templates = []
    for s in range(4):
        table = mm.gaussian_template(sizes[s], SPECIES_SIGMA[s], peak) - offset
        table[sizes[s]:, :] = 0
        table[:, sizes[s]:] = 0
        templates.append(np.clip(table, -32768, 32767))
    return np.array(templates, dtype=np.int64)


def random_ions(rng, height, width, count, species_count, edge_share=0.3):
    """Ion positions, some on the window edges, with a species width each."""
    ions = []
    for _ in range(count):
        if rng.random() < edge_share:
            x = float(rng.choice([0, width - 1, rng.uniform(0, width - 1)]))
            y = float(rng.choice([0, height - 1, rng.uniform(0, height - 1)]))
        else:
            x = rng.uniform(2, width - 3)
            y = rng.uniform(2, height - 3)
        species = int(rng.integers(0, species_count))
        ions.append((x, y, SPECIES_SIGMA[species], float(rng.uniform(800, 5000))))
    return ions
