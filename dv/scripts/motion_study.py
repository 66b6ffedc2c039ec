#!/usr/bin/env python3
"""Micromotion study of the fitter's width rounds, in float64"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "units", "fit"))

import fit_frames as ff  # noqa: E402
import fit_model as fm  # noqa: E402
import frames  # noqa: E402


def moving_scene(rng, width, height, xs, ys, photons, sigma, background, motion, direction,
                 fit_iters=4, size=9):
    """One frame of single-species ions with micromotion, cut as the matcher sends it.

    The windows, initial estimates and configuration follow the fitter
    testbench's scenes, with the image rendered by frames.ion_fractions.
    """
    xs = np.asarray(xs, dtype=np.float64)
    ys = np.asarray(ys, dtype=np.float64)
    count = xs.size
    photons = np.broadcast_to(np.asarray(photons, dtype=np.float64), (count,))
    motion = np.broadcast_to(np.asarray(motion, dtype=np.float64), (count,))
    direction = np.broadcast_to(np.asarray(direction, dtype=np.float64), (count,))
    cfg = fm.FitConfig(psf_code=(ff.psf_code(sigma),) * 4, tmpl_size=(size,) * 4,
                       fit_iters=fit_iters, win_width=width, win_height=height)

    # Render the Poisson image in Q12.4 codes
    expected = np.full((height, width), float(background))
    for i in range(count):
        expected += photons[i] * frames.ion_fractions(xs[i], ys[i], sigma, height, width,
                                                      motion[i], direction[i])
    codes = rng.poisson(expected).astype(np.int64) * 16
    codes = np.where(codes > ff.CODE_MAX - 1, ff.FLAG_HIGH, codes)

    scene = ff.Scene(width=width, height=height, cfg=cfg, species_count=1, codes=codes,
                     truth_x=xs, truth_y=ys, photons=np.array(photons),
                     species=np.zeros(count, dtype=np.int64), sigma_true=(sigma,) * 4,
                     background=float(background))
    true_x, true_y = frames.motion_truth(motion, direction)
    scene.notes["motion"] = np.stack([true_x, true_y], axis=1)

    # Stand in for the matcher's initial estimates
    for i in range(count):
        cx, cy = ff.window_centre(xs[i], ys[i], width, height)
        bg_code = int(np.floor(16.0 * rng.normal(background, 0.1 * background + 0.5) + 0.5))
        centre = int(codes[cy, cx])
        amplitude = 0 if ff.is_flagged(centre) else ff.saturate16(centre - bg_code)
        scene.ions.append(fm.FitIon(species=0, x=cx, y=cy, amplitude=amplitude,
                                    background=ff.saturate16(bg_code)))
        scene.windows.append(ff.cut_window(codes, cx, cy, size))
    return scene
