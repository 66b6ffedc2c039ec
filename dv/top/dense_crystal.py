"""Dense 2D crystals for the fitter's load"""

import argparse
import sys
import time
from pathlib import Path

import numpy as np

_MODEL = str(Path(__file__).resolve().parents[1] / "model")
if _MODEL not in sys.path:
    sys.path.insert(0, _MODEL)

import fit_model
import frames
import match_model
import pxt_model

WIDTH, HEIGHT = 512, 64
SPECIES = 4
SIZE = 9
ROUNDS = 4
MATCH_THRESHOLD = 0x4000
SHAPES = ((8, 8), (16, 4), (32, 2))


def crystal_sites(columns, rows, pitch, lattice):
    """Square or triangular lattice of columns x rows sites at a spacing of pitch pixels, centred in the window."""
    stagger, row_pitch = (0.5, pitch * np.sqrt(3.0) / 2.0) if lattice == "triangular" else (0.0, pitch)
    x = np.array([pitch * (c + stagger * (r % 2)) for r in range(rows) for c in range(columns)])
    y = np.array([row_pitch * r for r in range(rows) for _ in range(columns)])
    return x - x.mean() + WIDTH / 2, y - y.mean() + HEIGHT / 2


def dense_frames(columns, rows, pitch, sigma, photons, count, seed, lattice="square", background=None):
    """Frames of the crystal with fresh jitter and noise, and their truths.

    photons is a (low, high) range drawn once per ion. The crystal is moved by
    a random sub-pixel offset once, so its sites do not sit on pixel centres."""
    rng = np.random.default_rng(seed)
    x, y = crystal_sites(columns, rows, pitch, lattice)
    x = x + rng.uniform(0.0, 1.0)
    y = y + rng.uniform(0.0, 1.0)
    level = rng.uniform(photons[0], photons[1], x.size)
    if background is None:
        background = float(rng.uniform(2.0, 20.0))
    images, truths = [], []
    for _ in range(count):
        truth = frames.Truth(x=x + rng.normal(0.0, 0.05, x.size), y=y + rng.normal(0.0, 0.05, x.size),
                             photons=level, sigma=sigma, background=background)
        images.append(frames.render(truth, HEIGHT, WIDTH, rng))
        truths.append(truth)
    return images, truths


def psf_codes():
    return tuple(frames.psf_code(s) for s in frames.SPECIES_SIGMA[:SPECIES])


def model_templates():
    return [frames.template_coefficients(SIZE, frames.SPECIES_SIGMA[k]) for k in range(SPECIES)]


def resolve(image, truth, templates=None):
    """Detector and matcher of the model on one frame, against the truth.

    Returns a dict: candidates, accepted ions, whether every true ion has
    exactly one accepted ion within 1.5 pixels and no ion is left over, and
    the neighbour count of every accepted ion by the fitter's rule."""
    setup = frames.SCENE_SETUP
    codes = pxt_model.convert(image, setup["cal_offset"], setup["cal_gain"])
    candidates, overflow = pxt_model.detect(codes, setup["det_box"], setup["det_taps"], setup["det_threshold"])
    config = match_model.MatchConfig(species_count=SPECIES, tmpl_size=(SIZE,) * 4)
    _, ions, ion_overflow = match_model.match_frame(codes, candidates, templates or model_templates(), config,
                                                    MATCH_THRESHOLD)

    # Pair accepted ions with the truth
    taken = np.zeros(truth.x.size, dtype=int)
    stray = 0
    for ion in ions:
        distance = np.hypot(truth.x - ion.x, truth.y - ion.y)
        nearest = int(np.argmin(distance))
        if distance[nearest] <= 1.5:
            taken[nearest] += 1
        else:
            stray += 1
    whole = bool(np.all(taken == 1)) and stray == 0 and not overflow and not ion_overflow

    fit_ions = [fit_model.FitIon(species=ion.species, x=ion.x, y=ion.y, amplitude=ion.amplitude,
                                 background=ion.background) for ion in ions]
    fit_config = fit_model.FitConfig(psf_code=psf_codes(), tmpl_size=(SIZE,) * 4, fit_iters=ROUNDS,
                                     win_width=WIDTH, win_height=HEIGHT)
    neighbours = [len(found) for found in fit_model.find_neighbours(fit_ions, fit_config)]
    return {"candidates": len(candidates), "accepted": len(ions), "whole": whole, "neighbours": neighbours,
            "species": [ion.species for ion in ions]}


def judge(columns, rows, pitch, sigma, photons, count, seed, lattice):
    """Resolve count frames of one crystal; whole only when every frame is."""
    images, truths = dense_frames(columns, rows, pitch, sigma, photons, count, seed, lattice)
    results = [resolve(image, truth) for image, truth in zip(images, truths)]
    counts = [n for result in results for n in result["neighbours"]]
    return {
        "whole": all(result["whole"] for result in results),
        "accepted": min(result["accepted"] for result in results),
        "mean": float(np.mean(counts)) if counts else 0.0,
        "largest": max(counts, default=0),
    }


def search(args):
    """Scan shapes, widths, spacings and photon ranges; print the resolved crystals."""
    started = time.time()
    best = None
    for (columns, rows), lattice in ((shape, lattice) for shape in SHAPES for lattice in ("square", "triangular")):
        for sigma in args.widths:
            for low, high in args.photons:
                # Walk the spacing up until the crystal is resolved on every seed
                for pitch in np.arange(args.pitch_low, args.pitch_high + 1e-9, args.pitch_step):
                    if (rows - 1) * pitch > HEIGHT - 12 or (columns - 0.5) * pitch > WIDTH - 12:
                        continue
                    verdicts = [judge(columns, rows, pitch, sigma, (low, high), args.frames, seed, lattice)
                                for seed in args.seeds]
                    if all(v["whole"] for v in verdicts):
                        mean = min(v["mean"] for v in verdicts)
                        largest = max(v["largest"] for v in verdicts)
                        print(f"{lattice:10s} {columns:2d}x{rows:<2d} width {sigma:.1f} photons {low:.0f}-{high:.0f} "
                              f"spacing {pitch:.2f} px ({pitch / sigma:.2f} widths): resolved, "
                              f"neighbours mean {mean:.2f} largest {largest}", flush=True)
                        if best is None or mean > best[0]:
                            best = (mean, largest, lattice, columns, rows, sigma, low, high, pitch)
                        break
                    accepted = min(v["accepted"] for v in verdicts)
                    if args.verbose:
                        print(f"{lattice:10s} {columns:2d}x{rows:<2d} width {sigma:.1f} photons {low:.0f}-{high:.0f} "
                              f"spacing {pitch:.2f} px: {accepted} accepted at least", flush=True)
    if best is not None:
        mean, largest, lattice, columns, rows, sigma, low, high, pitch = best
        print(f"densest load: {lattice} {columns}x{rows} at {pitch:.2f} px, width {sigma:.1f}, photons {low:.0f}-{high:.0f}, "
              f"neighbours mean {mean:.2f} largest {largest}")
    print(f"search took {time.time() - started:.0f} s")


def main():
    parser = argparse.ArgumentParser(description="Search the densest 64-ion crystal that the model's detector resolves")
    parser.add_argument("--widths", type=float, nargs="+", default=[1.2, 1.4, 1.6, 2.0])
    parser.add_argument("--photons", type=lambda text: tuple(float(v) for v in text.split("-")), nargs="+",
                        default=[(4000.0, 5000.0), (5000.0, 5000.0)])
    parser.add_argument("--pitch-low", type=float, default=4.5)
    parser.add_argument("--pitch-high", type=float, default=9.0)
    parser.add_argument("--pitch-step", type=float, default=0.5)
    parser.add_argument("--frames", type=int, default=3)
    parser.add_argument("--seeds", type=int, nargs="+", default=[1701, 1702, 1703])
    parser.add_argument("--verbose", action="store_true")
    search(parser.parse_args())


if __name__ == "__main__":
    main()
