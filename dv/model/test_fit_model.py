# Fitter model checks

import os
import sys
from collections import Counter
from types import SimpleNamespace

import numpy as np
import pytest
from scipy.optimize import least_squares

import fit_model as fm
import pxt_model as pm

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "units", "fit"))
import fit_frames as ff  # noqa: E402

GRID = [(sigma, photons, background)
        for sigma in (1.2, 1.6, 2.0)
        for photons in (500, 2000, 5000)
        for background in (2, 20)]


def scipy_fit(ion, window, cfg):
    """Least-squares fit of the same model over the valid pixels, by SciPy."""
    size = cfg.tmpl_size[ion.species]
    sigma = cfg.sigma(ion.species)
    pix, valid = window
    grid_x, grid_y = fm.window_grid(ion.x, ion.y, size)
    mask = valid[:size, :size]
    data = pix[:size, :size][mask] / 16.0
    px = grid_x[mask]
    py = grid_y[mask]

    def residual(p):
        return p[3] + p[2] * fm.gaussian(px, py, p[0], p[1], sigma) - data

    start = fm.initial_params(ion)
    fit = least_squares(residual, start, method="lm", xtol=1e-14, ftol=1e-14, gtol=1e-14)
    return fit.x


def isolated(seed, sigma, photons, background, x=None, y=None, width=32, height=24):
    rng = np.random.default_rng(seed)
    if x is None:
        x = width / 2 + rng.uniform(-0.5, 0.5)
    if y is None:
        y = height / 2 + rng.uniform(-0.5, 0.5)
    return ff.make_scene(rng, width, height, [x], [y], [photons], [0], (sigma,), background,
                         fit_iters=4)


# Converged fit against SciPy

@pytest.mark.parametrize("case", range(len(GRID)))
def test_converged_fit_matches_scipy(case):
    sigma, photons, background = GRID[case]
    for seed in range(4):
        scene = isolated(700 + 10 * case + seed, sigma, photons, background)
        ours = fm.fit_frame(scene.ions, scene.windows, scene.cfg, rounds=40)[0]
        ref = scipy_fit(scene.ions[0], scene.windows[0], scene.cfg)
        assert abs(ours.x - ref[0]) < 1e-6 and abs(ours.y - ref[1]) < 1e-6, (ours, ref)
        assert ours.amplitude == pytest.approx(ref[2], rel=1e-6)
        assert ours.background == pytest.approx(ref[3], rel=1e-6, abs=1e-6)
        assert ours.converged and not ours.clipped and not ours.singular


def test_four_rounds_near_converged():
    worst = 0.0
    for case, (sigma, photons, background) in enumerate(GRID):
        scene = isolated(900 + case, sigma, photons, background)
        four = fm.fit_frame(scene.ions, scene.windows, scene.cfg)[0]
        many = fm.fit_frame(scene.ions, scene.windows, scene.cfg, rounds=40)[0]
        worst = max(worst, abs(four.x - many.x), abs(four.y - many.y))
    assert worst < 1.0 / 256


def test_clipped_window_matches_scipy():
    scene = isolated(11, 1.4, 3000, 10, x=0.4, y=22.3)
    pix, valid = scene.windows[0]
    assert not valid.all()
    ours = fm.fit_frame(scene.ions, scene.windows, scene.cfg, rounds=40)[0]
    ref = scipy_fit(scene.ions[0], scene.windows[0], scene.cfg)
    assert abs(ours.x - ref[0]) < 1e-6 and abs(ours.y - ref[1]) < 1e-6


def test_saturated_pixels_excluded():
    rng = np.random.default_rng(12)
    scene = ff.make_scene(rng, 32, 24, [16.2], [11.7], [3000], [0], (1.5,), 8,
                          saturate=[(17, 12), (16, 11)])
    pix, valid = scene.windows[0]
    assert valid.sum() == 79
    ours = fm.fit_frame(scene.ions, scene.windows, scene.cfg, rounds=40)[0]
    ref = scipy_fit(scene.ions[0], scene.windows[0], scene.cfg)
    assert abs(ours.x - ref[0]) < 1e-6 and abs(ours.y - ref[1]) < 1e-6


# Parts of the algorithm

def test_ldl_solve_matches_numpy():
    rng = np.random.default_rng(13)
    for _ in range(50):
        a = rng.normal(size=(4, 4))
        matrix = a @ a.T + 0.1 * np.eye(4)
        rhs = rng.normal(size=4)
        solution, ratio = fm.ldl_solve(matrix, rhs)
        assert np.allclose(solution, np.linalg.solve(matrix, rhs))
        assert ratio > 0
    assert fm.ldl_solve(np.zeros((4, 4)), np.ones(4))[0] is None
    # Two equal columns leave a zero pivot
    near = np.array([[4.0, 2.0, 2.0, 0.0], [2.0, 3.0, 3.0, 0.0], [2.0, 3.0, 3.0, 0.0],
                     [0.0, 0.0, 0.0, 1.0]])
    assert fm.ldl_solve(near, np.ones(4))[0] is None


def test_single_valid_pixel_is_singular():
    scene = isolated(14, 1.5, 2000, 5)
    pix, valid = scene.windows[0]
    keep = np.zeros_like(valid)
    keep[4, 4] = True
    result = fm.fit_frame(scene.ions, [(pix * keep, keep)], scene.cfg)[0]
    assert result.singular and not result.converged and not result.clipped
    assert (result.x_q8, result.y_q8) == (scene.ions[0].x * 256, scene.ions[0].y * 256)


def test_initial_estimates_and_limits():
    ion = fm.FitIon(species=0, x=3, y=4, amplitude=0, background=-0x8000)
    assert list(fm.initial_params(ion)) == [3.0, 4.0, 1.0, -2048.0]
    ion = fm.FitIon(species=0, x=3, y=4, amplitude=0x7FFF, background=0x7FFF)
    assert list(fm.initial_params(ion)) == [3.0, 4.0, 0x7FFF / 16, 0x7FFF / 16]
    assert [fm.FitConfig(fit_iters=n).rounds for n in range(8)] == [1, 1, 2, 3, 4, 4, 4, 4]
    assert fm.FitConfig(psf_code=(3, 8, 9, 32)).sigma(0) == 0.5
    assert fm.FitConfig(psf_code=(3, 8, 9, 32)).sigma(3) == 2.0


def ion_at(x, y, species=0):
    return fm.FitIon(species=species, x=x, y=y, amplitude=100, background=0)


def test_neighbour_rule_window_box():
    # Species 0 reaches 3 pixels past a 9x9 box, species 1 reaches 6 past a 5x5 one
    cfg = fm.FitConfig(psf_code=(16, 32, 16, 16), tmpl_size=(9, 5, 9, 9))
    centre = ion_at(20, 10)
    edge = ion_at(27, 10)
    beyond = ion_at(28, 10)
    corner = ion_at(26, 16)
    past_corner = ion_at(27, 15)
    lists = fm.find_neighbours([centre, edge, beyond, corner, past_corner], cfg)
    assert lists[0] == [1, 3]

    # Exactly three widths from the box qualifies in one direction only
    wide = ion_at(30, 10, species=1)
    assert fm.find_neighbours([centre, wide], cfg) == [[1], []]
    assert fm.find_neighbours([centre, ion_at(31, 10, species=1)], cfg) == [[], []]


def test_neighbour_rule_keeps_every_ion_in_arrival_order():
    cfg = fm.FitConfig(psf_code=(16, 16, 16, 16))
    centre = ion_at(20, 10)

    # Check that distance from the centre plays no part in the order
    far_first = [ion_at(27, 10), ion_at(21, 10), ion_at(13, 13), ion_at(20, 8)]
    assert fm.find_neighbours([centre] + far_first, cfg)[0] == [1, 2, 3, 4]
    assert fm.find_neighbours(far_first + [centre], cfg)[4] == [0, 1, 2, 3]

    # Place 63 others inside an 11x11 square: all of them qualify
    square = [ion_at(20 + dx, 10 + dy) for dy in range(-5, 6) for dx in range(-5, 6)
              if (dx, dy) != (0, 0)][:63]
    lists = fm.find_neighbours([centre] + square, cfg)
    assert lists[0] == list(range(1, 64))
    assert all(0 in lists[j] for j in range(1, 64))

    # Check that one ion past the reach is left out and the rest keep their order
    mixed = square[:40] + [ion_at(28, 10)] + square[40:62]
    lists = fm.find_neighbours([centre] + mixed, cfg)
    assert lists[0] == [j for j in range(1, 64) if j != 41]


def gauss_newton_step(scene, params, index, neighbours):
    """Undamped step of one ion at the given parameters, by numpy's solver."""
    cfg = scene.cfg
    ion = scene.ions[index]
    size = cfg.tmpl_size[ion.species]
    pix, valid = scene.windows[index]
    grid_x, grid_y = fm.window_grid(ion.x, ion.y, size)
    data = pix[:size, :size] / 16.0
    for j in neighbours:
        x, y, amplitude, _ = params[j]
        data = data - amplitude * fm.gaussian(grid_x, grid_y, x, y, cfg.sigma(scene.ions[j].species))
    normal, rhs = fm.normal_equations(data, valid[:size, :size], grid_x, grid_y, params[index],
                                      cfg.sigma(ion.species))
    return np.linalg.solve(normal, rhs)


def test_damping_from_round_two():
    rng = np.random.default_rng(17)
    pair = ff.make_scene(rng, 48, 24, [18.3, 21.9, 38.2], [12.2, 11.8, 12.4], [3000, 2000, 2500],
                         [0, 0, 0], (1.5,), 6)
    one = fm.fit_frame(pair.ions, pair.windows, pair.cfg, rounds=1)
    two = fm.fit_frame(pair.ions, pair.windows, pair.cfg, rounds=2)
    assert [r.neighbours for r in one] == [[1], [0], []]
    params = [np.array([r.x, r.y, r.amplitude, r.background]) for r in one]
    for i, scale in ((0, 0.5), (1, 0.5), (2, 1.0)):
        step = scale * gauss_newton_step(pair, params, i, one[i].neighbours)
        assert np.allclose(two[i].step, step, rtol=1e-9, atol=1e-9)
        assert abs(step[0]) < 1 and abs(step[1]) < 1
        assert two[i].x == pytest.approx(params[i][0] + step[0], abs=1e-9)
        assert two[i].y == pytest.approx(params[i][1] + step[1], abs=1e-9)

    # Round 1 takes the full step for every ion
    start = [fm.initial_params(ion) for ion in pair.ions]
    for i in range(3):
        step = gauss_newton_step(pair, start, i, one[i].neighbours)
        assert np.allclose(one[i].step, step, rtol=1e-9, atol=1e-9)


def test_dense_ion_subtracts_every_neighbour():
    rng = np.random.default_rng(20)
    offsets = [(0, 0), (3, 0), (-3, 0), (0, 3), (0, -3), (2, 2), (-2, -2), (2, -2), (-2, 2)]
    xs = [20.2 + dx for dx, _ in offsets] + [40.6]
    ys = [12.3 + dy for _, dy in offsets] + [11.6]
    scene = ff.make_scene(rng, 48, 24, xs, ys, [2000] * 10, [0] * 10, (2.0,), 5)
    one = fm.fit_frame(scene.ions, scene.windows, scene.cfg, rounds=1)
    assert one[0].neighbours == [1, 2, 3, 4, 5, 6, 7, 8]
    assert not any(r.crowded for r in one)

    # Round 1 takes the full step against all eight neighbours
    start = [fm.initial_params(ion) for ion in scene.ions]
    step = gauss_newton_step(scene, start, 0, one[0].neighbours)
    assert np.allclose(one[0].step, step, rtol=1e-9, atol=1e-9)

    # Later rounds take half steps from the round before, for every coupled ion
    for rounds in (2, 3, 4):
        before = fm.fit_frame(scene.ions, scene.windows, scene.cfg, rounds=rounds - 1)
        later = fm.fit_frame(scene.ions, scene.windows, scene.cfg, rounds=rounds)
        params = [np.array([r.x, r.y, r.amplitude, r.background]) for r in before]
        for i in range(9):
            step = 0.5 * gauss_newton_step(scene, params, i, later[i].neighbours)
            assert np.allclose(later[i].step, step, rtol=1e-9, atol=1e-9), (rounds, i)
            assert (later[i].x, later[i].y) != (before[i].x, before[i].y)

    # The lone ion takes full steps
    assert not later[9].neighbours
    step = gauss_newton_step(scene, params, 9, [])
    assert np.allclose(later[9].step, step, rtol=1e-9, atol=1e-9)


def test_coupled_fixed_point_matches_scipy():
    rng = np.random.default_rng(18)
    for spacing, sigma in ((2.5, 1.2), (2.5, 2.0), (3.0, 1.6)):
        scene = ff.chain(rng, 4, spacing, sigma, 3000, 6, jitter=0.2)
        results = fm.fit_frame(scene.ions, scene.windows, scene.cfg, rounds=150)
        params = [np.array([r.x, r.y, r.amplitude, r.background]) for r in results]
        for i, (ion, res) in enumerate(zip(scene.ions, results)):
            assert res.neighbours, "chain ions should be coupled"
            size = scene.cfg.tmpl_size[0]
            pix, valid = scene.windows[i]
            grid_x, grid_y = fm.window_grid(ion.x, ion.y, size)
            mask = valid[:size, :size]
            data = pix[:size, :size] / 16.0
            for j in res.neighbours:
                data = data - params[j][2] * fm.gaussian(grid_x, grid_y, params[j][0], params[j][1],
                                                         scene.cfg.sigma(0))
            px, py, values = grid_x[mask], grid_y[mask], data[mask]

            def residual(p):
                return p[3] + p[2] * fm.gaussian(px, py, p[0], p[1], scene.cfg.sigma(0)) - values

            ref = least_squares(residual, params[i], method="lm", xtol=1e-14, ftol=1e-14,
                                gtol=1e-14).x
            assert abs(res.x - ref[0]) < 1e-6 and abs(res.y - ref[1]) < 1e-6, (spacing, i, res, ref)
            assert res.amplitude == pytest.approx(ref[2], rel=1e-6)


def test_residual_saturation():
    rng = np.random.default_rng(19)
    scene = ff.saturation_scene(rng, fit_iters=4)
    results = fm.fit_frame(scene.ions, scene.windows, scene.cfg)
    assert results[0].neighbours == [1, 2, 3, 4, 5] and not results[0].crowded
    after_one = fm.fit_frame(scene.ions, scene.windows, scene.cfg, rounds=1)
    assert all(r.amplitude == fm.AMPLITUDE_RANGE[1] for r in after_one[1:])

    # The neighbour models of round 1 exceed the residual range on exactly one pixel
    centre = scene.ions[0]
    grid_x, grid_y = fm.window_grid(centre.x, centre.y, 9)
    pile = sum(r.amplitude * fm.gaussian(grid_x, grid_y, r.x, r.y, scene.cfg.sigma(0))
               for r in after_one[1:])
    own = after_one[0]
    raw = (scene.windows[0][0] / 16.0 - pile
           - (own.amplitude * fm.gaussian(grid_x, grid_y, own.x, own.y, scene.cfg.sigma(0))
              + own.background))
    assert np.sum(raw < fm.RESIDUAL_RANGE[0]) == 1

    # Without the limit the ion's round 2 differs
    saved = fm.RESIDUAL_RANGE
    try:
        fm.RESIDUAL_RANGE = (-np.inf, np.inf)
        open_range = fm.fit_frame(scene.ions, scene.windows, scene.cfg, rounds=2)[0]
    finally:
        fm.RESIDUAL_RANGE = saved
    limited = fm.fit_frame(scene.ions, scene.windows, scene.cfg, rounds=2)[0]
    assert abs(open_range.background - limited.background) > 1.0


def test_step_clip_and_clamp():
    scene = isolated(15, 1.5, 4000, 5, x=12.0, y=12.0)
    ion = scene.ions[0]
    ion.x += 2
    scene.windows[0] = ff.cut_window(scene.codes, ion.x, ion.y, 9)
    one = fm.FitConfig(**{**scene.cfg.__dict__, "fit_iters": 1})
    result = fm.fit_frame(scene.ions, scene.windows, one)[0]
    assert result.clipped and result.step[0] < -1.0
    assert result.x == pytest.approx(13.0)
    # Four rounds: the last step is small, so the clip is no longer reported
    result = fm.fit_frame(scene.ions, scene.windows, scene.cfg)[0]
    assert not result.clipped and abs(result.x - 12.0) < 0.1

    # An ion beyond the right edge is held at W - 1 and reported clipped
    edge = isolated(16, 1.5, 4000, 5, x=31.6, y=12.0, width=32)
    result = fm.fit_frame(edge.ions, edge.windows, edge.cfg)[0]
    assert result.x == 31.0 and result.x_q8 == 31 * 256 and result.clipped
    assert fm.to_q8(5.5) == 1408 and fm.to_q8(5.5 - 1 / 512) == 1408
    assert fm.to_q8(5.5 - 1.01 / 512) == 1407


# Width rounds

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
import frames  # noqa: E402
import motion_study as ms  # noqa: E402

WIDE_OPEN = fm.WidthScheme(step_limit=np.inf, band_low_scale=1e-3, band_high_offset=np.inf)


def estimating(cfg, rounds=2, enable=0xF, base=(0, 0, 0, 0), converge=0x40):
    return fm.FitConfig(**{**cfg.__dict__, "motion_rounds": rounds, "motion_enable": enable,
                           "motion_base": base, "motion_converge": converge})


def moving_ion(seed, sigma, photons, background, motion, direction, width=32, height=24):
    rng = np.random.default_rng(seed)
    x = width / 2 + rng.uniform(-0.5, 0.5)
    y = height / 2 + rng.uniform(-0.5, 0.5)
    return ms.moving_scene(rng, width, height, [x], [y], [photons], sigma, background, [motion],
                           [direction])


def scipy_width_fit(ion, window, cfg, position, start, subtract=None):
    """Least-squares fit of (sx, sy, A, B) at a held position over the valid pixels, by SciPy."""
    size = cfg.tmpl_size[ion.species]
    pix, valid = window
    grid_x, grid_y = fm.window_grid(ion.x, ion.y, size)
    mask = valid[:size, :size]
    data = pix[:size, :size] / 16.0
    if subtract is not None:
        data = data - subtract
    px, py, values = grid_x[mask], grid_y[mask], data[mask]

    def residual(p):
        return p[3] + p[2] * fm.elliptic_gaussian(px, py, position[0], position[1], p[0], p[1]) - values

    return least_squares(residual, start, method="lm", xtol=1e-14, ftol=1e-14, gtol=1e-14).x


def test_moving_ion_second_moments():
    # A pixel-integrated Gaussian has the variance sigma^2 + 1/12 per axis
    for motion, direction in ((0.0, 0.0), (1.0, 0.0), (1.5, 0.7), (0.8, np.pi / 2)):
        image = frames.ion_fractions(30.2, 29.6, 1.4, 60, 60, motion, direction)
        rows, cols = np.mgrid[0:60, 0:60]
        mean_x = (image * cols).sum()
        mean_y = (image * rows).sum()
        true_x, true_y = frames.motion_truth(motion, direction)
        base = 1.4 ** 2 + 1.0 / 12.0
        assert image.sum() == pytest.approx(1.0, abs=1e-12)
        assert (mean_x, mean_y) == pytest.approx((30.2, 29.6), abs=1e-9)
        assert (image * (cols - mean_x) ** 2).sum() - base == pytest.approx(true_x, abs=1e-9)
        assert (image * (rows - mean_y) ** 2).sum() - base == pytest.approx(true_y, abs=1e-9)
        cross = (image * (cols - mean_x) * (rows - mean_y)).sum()
        assert cross == pytest.approx(0.5 * motion ** 2 * np.sin(direction) * np.cos(direction),
                                      abs=1e-9)
    assert np.array_equal(frames.ion_fractions(3.3, 4.4, 1.2, 10, 12),
                          frames.pixel_fractions(3.3, 4.4, 1.2, 10, 12))


MOVING_GRID = [(sigma, photons, background, motion)
               for sigma in (1.2, 2.0)
               for photons in (2000, 5000)
               for background in (2, 20)
               for motion in (0.0, 0.8, 1.5)]


@pytest.mark.parametrize("case", range(len(MOVING_GRID)))
def test_converged_width_fit_matches_scipy(case):
    sigma, photons, background, motion = MOVING_GRID[case]
    for seed in range(3):
        scene = moving_ion(300 + 10 * case + seed, sigma, photons, background, motion,
                           0.4 + seed)
        cfg = estimating(scene.cfg)
        ours = fm.fit_frame(scene.ions, scene.windows, cfg, rounds=40, width_rounds=120,
                            scheme=WIDE_OPEN)[0]
        est = ours.motion
        start = [cfg.sigma(0) ** 2, cfg.sigma(0) ** 2, ours.amplitude, ours.background]
        ref = scipy_width_fit(scene.ions[0], scene.windows[0], cfg, (ours.x, ours.y), start)
        assert est.estimated and not est.singular and est.converged, est
        assert est.sx == pytest.approx(ref[0], abs=1e-6) and est.sy == pytest.approx(ref[1], abs=1e-6)
        assert est.amplitude == pytest.approx(ref[2], rel=1e-7)
        # Allow the background a few 1e-6: it is the flattest direction of the cost, and SciPy's
        # stopping rule leaves it there with a cost no lower than the model's on some processors
        assert est.background == pytest.approx(ref[3], abs=1e-5)
        assert (ours.x, ours.y) == (fm.fit_frame(scene.ions, scene.windows, scene.cfg, rounds=40)[0].x,
                                    fm.fit_frame(scene.ions, scene.windows, scene.cfg, rounds=40)[0].y)


def test_chain_width_fixed_point_matches_scipy():
    rng = np.random.default_rng(31)
    for spacing, sigma in ((3.0, 1.2), (3.0, 2.0), (4.0, 1.6)):
        pitch = spacing * sigma
        xs = 14 + pitch * np.arange(4) + rng.uniform(-0.2, 0.2, 4)
        ys = 12 + rng.uniform(-0.2, 0.2, 4)
        width = int(np.ceil(xs[-1] + 14))
        scene = ms.moving_scene(rng, width, 24, xs, ys, 4000, sigma, 5, [1.0, 0.0, 1.4, 0.6],
                                [0.3, 0.0, 1.2, 2.0])
        cfg = estimating(scene.cfg)
        results = fm.fit_frame(scene.ions, scene.windows, cfg, rounds=150, width_rounds=150)
        size = cfg.tmpl_size[0]
        for i, (ion, res) in enumerate(zip(scene.ions, results)):
            assert res.neighbours, "chain ions should be coupled"
            grid_x, grid_y = fm.window_grid(ion.x, ion.y, size)
            others = sum(results[j].motion.amplitude
                         * fm.elliptic_gaussian(grid_x, grid_y, results[j].x, results[j].y,
                                                results[j].motion.sx, results[j].motion.sy)
                         for j in res.neighbours)
            est = res.motion
            ref = scipy_width_fit(ion, scene.windows[i], cfg, (res.x, res.y),
                                  [est.sx, est.sy, est.amplitude, est.background], subtract=others)
            assert est.sx == pytest.approx(ref[0], abs=1e-7), (spacing, i, est, ref)
            assert est.sy == pytest.approx(ref[1], abs=1e-7), (spacing, i, est, ref)
            assert est.amplitude == pytest.approx(ref[2], rel=1e-7)


def numeric_width_step(scene, cfg, params, index, neighbours, widths):
    """Gauss-Newton step of one ion's widths with a finite-difference Jacobian."""
    ion = scene.ions[index]
    size = cfg.tmpl_size[ion.species]
    pix, valid = scene.windows[index]
    grid_x, grid_y = fm.window_grid(ion.x, ion.y, size)
    data = pix[:size, :size] / 16.0
    for j in neighbours:
        nsx, nsy, amplitude, _ = widths[j]
        data = data - amplitude * np.exp(-(grid_x - params[j][0]) ** 2 / (2 * nsx)
                                         - (grid_y - params[j][1]) ** 2 / (2 * nsy))
    mask = valid[:size, :size]
    x, y = params[index][:2]

    def model(p):
        return (p[2] * np.exp(-(grid_x - x) ** 2 / (2 * p[0]) - (grid_y - y) ** 2 / (2 * p[1]))
                + p[3])[mask]

    theta = np.array(widths[index], dtype=float)
    columns = []
    for k in range(4):
        delta = np.zeros(4)
        delta[k] = 1e-6 * max(abs(theta[k]), 1.0)
        columns.append((model(theta + delta) - model(theta - delta)) / (2 * delta[k]))
    jac = np.stack(columns, axis=1)
    return np.linalg.lstsq(jac, data[mask] - model(theta), rcond=None)[0]


def test_width_rounds_step_by_step():
    rng = np.random.default_rng(33)
    scene = ms.moving_scene(rng, 48, 24, [17.3, 21.2, 38.2], [12.2, 11.8, 12.4],
                            [3000, 2500, 2500], 1.5, 6, [1.0, 0.5, 1.2], [0.2, 1.0, 2.5])
    cfg = estimating(scene.cfg, enable=0x1)
    one = fm.fit_frame(scene.ions, scene.windows, estimating(cfg, rounds=1))
    two = fm.fit_frame(scene.ions, scene.windows, cfg)
    plain = fm.fit_frame(scene.ions, scene.windows, scene.cfg)
    assert [r.neighbours for r in two] == [[1], [0], []]
    params = [(r.x, r.y) for r in plain]
    variance = cfg.sigma(0) ** 2

    # Round 1 starts from sigma^2 and the position rounds' amplitude and background
    start = [(variance, variance, r.amplitude, r.background) for r in plain]
    for i in range(3):
        step = numeric_width_step(scene, cfg, params, i, two[i].neighbours, start)
        assert np.allclose(one[i].motion.step, step, rtol=1e-5, atol=1e-5), (i, one[i].motion.step, step)

    # Round 2 subtracts the neighbours at their round-1 widths and takes the full step
    after = [(r.motion.sx, r.motion.sy, r.motion.amplitude, r.motion.background) for r in one]
    for i in range(3):
        step = numeric_width_step(scene, cfg, params, i, two[i].neighbours, after)
        assert np.allclose(two[i].motion.step, step, rtol=1e-5, atol=1e-5), i
        expected = np.clip(np.array(after[i][:2]) + step[:2], *fm.SPEC_WIDTH_SCHEME.band(cfg.sigma(0)))
        assert (two[i].motion.sx, two[i].motion.sy) == pytest.approx(tuple(expected), abs=1e-6)

    # Positions and position flags do not depend on the width rounds
    for got, ref in zip(two, plain):
        assert (got.x_q8, got.y_q8, got.converged, got.clipped) == \
            (ref.x_q8, ref.y_q8, ref.converged, ref.clipped)


def test_species_enable_and_neighbour_widths():
    rng = np.random.default_rng(34)
    scene = ms.moving_scene(rng, 40, 24, [15.2, 19.9], [12.1, 11.7], [4000, 4000], 1.4, 5,
                            [1.2, 1.2], [0.0, 0.0])
    scene.ions[1].species = 1
    cfg = estimating(scene.cfg, enable=0x1)
    results = fm.fit_frame(scene.ions, scene.windows, cfg)
    assert results[0].motion.estimated and not results[1].motion.estimated
    assert results[1].motion == fm.MotionResult()
    assert results[1].motion.flags_code == 0

    # The ion without the estimator is subtracted at sigma^2 and its position-round amplitude
    plain = fm.fit_frame(scene.ions, scene.windows, scene.cfg)
    variance = cfg.sigma(0) ** 2
    params = [(r.x, r.y) for r in plain]
    widths = [(variance, variance, r.amplitude, r.background) for r in plain]
    one = fm.fit_frame(scene.ions, scene.windows, estimating(cfg, rounds=1, enable=0x1))
    widths[0] = (one[0].motion.sx, one[0].motion.sy, one[0].motion.amplitude,
                 one[0].motion.background)
    step = numeric_width_step(scene, cfg, params, 0, [1], widths)
    assert np.allclose(results[0].motion.step, step, rtol=1e-5, atol=1e-5)

    # ROUNDS of 0 turns the estimator off, and 3 runs two rounds
    off = fm.fit_frame(scene.ions, scene.windows, estimating(cfg, rounds=0))
    assert not any(r.motion.estimated for r in off)
    three = fm.fit_frame(scene.ions, scene.windows, estimating(cfg, rounds=3, enable=0x1))
    assert len(three[0].motion.history) == 2
    assert (three[0].motion.sx, three[0].motion.sy) == (results[0].motion.sx, results[0].motion.sy)


def test_reported_codes_and_baseline():
    scene = moving_ion(35, 1.6, 5000, 4, 1.0, 0.0)
    base_code = int(round((scene.cfg.sigma(0) ** 2 + 1 / 12) * 4096))
    cfg = estimating(scene.cfg, base=(base_code, 0, 0, 0))
    est = fm.fit_frame(scene.ions, scene.windows, cfg)[0].motion
    base = base_code / 4096
    assert est.vx == pytest.approx(est.sx - base) and est.vy == pytest.approx(est.sy - base)
    assert est.vx_code == int(np.floor(512 * est.vx + 0.5))
    assert est.vy_code == int(np.floor(512 * est.vy + 0.5))
    assert 0.3 < est.vx < 0.8 and abs(est.vy) < 0.15
    assert fm.to_q9(-16.5) == -8192 and fm.to_q9(16.0) == 8191 and fm.to_q9(1.5 / 512) == 2
    assert fm.to_q9(-1.5 / 512) == -1
    est = fm.fit_frame(scene.ions, scene.windows, estimating(scene.cfg))[0].motion
    assert est.vx == est.sx and est.vx_code == fm.to_q9(est.sx)
    flags = fm.MotionResult(estimated=True, converged=True, saturated=True)
    assert flags.flags_code == 0b11001


def test_width_convergence_threshold():
    scene = moving_ion(36, 1.4, 5000, 3, 0.5, 1.0)
    cfg = estimating(scene.cfg)
    est = fm.fit_frame(scene.ions, scene.windows, cfg, width_rounds=12)[0].motion
    assert est.converged and max(abs(est.step[0]), abs(est.step[1])) < 1e-3
    never = fm.fit_frame(scene.ions, scene.windows, estimating(scene.cfg, converge=0),
                         width_rounds=12)[0].motion
    assert not never.converged
    step = fm.fit_frame(scene.ions, scene.windows, estimating(scene.cfg, rounds=1))[0].motion.step
    limit = max(abs(step[0]), abs(step[1]))
    code = int(np.floor(limit * 4096))
    assert not fm.fit_frame(scene.ions, scene.windows,
                            estimating(scene.cfg, rounds=1, converge=code))[0].motion.converged
    assert fm.fit_frame(scene.ions, scene.windows,
                        estimating(scene.cfg, rounds=1, converge=code + 1))[0].motion.converged


def test_width_clip_and_band():
    # A wide smear at width 1.2 needs more than C in round 1 and ends past the band
    scene = moving_ion(37, 1.2, 5000, 2, 3.2, 0.0)
    cfg = estimating(scene.cfg, rounds=1)
    est = fm.fit_frame(scene.ions, scene.windows, cfg)[0].motion
    variance = cfg.sigma(0) ** 2
    low, high = fm.SPEC_WIDTH_SCHEME.band(cfg.sigma(0))
    assert (low, high) == (variance / 2, variance + 2.5)
    assert est.clipped and est.step[0] > fm.WIDTH_STEP_LIMIT
    assert est.sx == pytest.approx(variance + fm.WIDTH_STEP_LIMIT)
    many = fm.fit_frame(scene.ions, scene.windows, cfg, width_rounds=8)[0].motion
    assert many.clipped and many.sx == high

    # The clip of an earlier round stays reported
    scene = moving_ion(38, 1.2, 5000, 2, 1.5, 0.0)
    tight = fm.WidthScheme(step_limit=1.0)
    first = fm.fit_frame(scene.ions, scene.windows, estimating(scene.cfg, rounds=1),
                         scheme=tight)[0].motion
    both = fm.fit_frame(scene.ions, scene.windows, estimating(scene.cfg, rounds=2),
                        scheme=tight)[0].motion
    assert first.clipped and max(abs(both.step[0]), abs(both.step[1])) < 1.0
    assert low <= both.moved[0] <= high and low <= both.moved[1] <= high and both.clipped

    # A still, bright ion stays inside every limit
    scene = moving_ion(39, 1.6, 5000, 2, 0.0, 0.0)
    est = fm.fit_frame(scene.ions, scene.windows, estimating(scene.cfg))[0].motion
    assert not est.clipped and not est.singular and not est.saturated


def test_width_steps_of_every_round():
    # Round 1 needs more than the clip, round 2 stays inside it
    scene = moving_ion(40, 2.0, 5000, 2, 1.8, 0.0)
    cfg = estimating(scene.cfg)
    est = fm.fit_frame(scene.ions, scene.windows, cfg)[0].motion
    plain = fm.fit_frame(scene.ions, scene.windows, scene.cfg)[0]
    params = [(plain.x, plain.y)]
    variance = cfg.sigma(0) ** 2
    limit = fm.WIDTH_STEP_LIMIT

    # Check each round against a finite-difference step from the widths it starts at
    first = numeric_width_step(scene, cfg, params, 0, [],
                               [(variance, variance, plain.amplitude, plain.background)])
    widths = variance + np.clip(first[:2], -limit, limit)
    after = (widths[0], widths[1], plain.amplitude + first[2], plain.background + first[3])
    second = numeric_width_step(scene, cfg, params, 0, [], [after])
    assert first[0] > limit + 0.1 and max(abs(second[0]), abs(second[1])) < limit - 0.1
    assert len(est.steps) == 2 and est.steps[-1] == est.step
    assert np.allclose(est.steps[0], first, rtol=1e-5, atol=1e-5), (est.steps[0], first)
    assert np.allclose(est.steps[1], second, rtol=1e-5, atol=1e-5), (est.steps[1], second)
    assert est.clipped

    # The width rounds alone keep the same steps
    again = fm.refit_widths(scene.ions, scene.windows, cfg, [plain])[0]
    assert again.steps == est.steps


def motion_case(steps, ion_clipped, ion_converged=False):
    """Hand-made model estimate and ion record at PSF code 0x28, band [3.125, 8.75] px^2.

    A step of None is a singular round, which keeps the widths."""
    variance = 6.25
    low, high = 3.125, 8.75
    history, moves = [], []
    sx = sy = variance
    clipped = False
    for step in steps:
        if step is None:
            history.append((None, 0.5))
            moves.append(None)
            continue
        moved = (sx + np.clip(step[0], -2.0, 2.0), sy + np.clip(step[1], -2.0, 2.0))
        sx, sy = (float(np.clip(value, low, high)) for value in moved)
        clipped |= (max(abs(step[0]), abs(step[1])) > 2.0
                    or not all(low <= value <= high for value in moved))
        history.append((np.array([sx, sy, 300.0, 2.0]), 0.5))
        moves.append(moved)
    last = steps[-1]
    converged = last is not None and max(abs(last[0]), abs(last[1])) < 0x40 / 4096
    motion = fm.MotionResult(estimated=True, converged=converged, clipped=clipped,
                             singular=any(step is None for step in steps), sx=sx, sy=sy,
                             amplitude=300.0, background=2.0, vx=sx, vy=sy, vx_code=fm.to_q9(sx),
                             vy_code=fm.to_q9(sy), step=last, steps=list(steps), moves=moves,
                             moved=moves[-1], pivot_ratio=0.5, history=history)
    flags = (pm.MOTION_ESTIMATED | (pm.MOTION_CLIPPED if ion_clipped else 0)
             | (pm.MOTION_CONVERGED if ion_converged else 0)
             | (pm.MOTION_SINGULAR if motion.singular else 0))
    ion = pm.Ion(x=0, y=0, motion_vx=int(round(sx * 512)), motion_vy=int(round(sy * 512)),
                 motion_flags=flags)
    return motion, ion


def test_compare_motion_clip_of_any_round():
    context = SimpleNamespace(psf_widths=(0x28,) * 4, motion_converge=0x40)
    tolerance = pm.MOTION_TOLERANCE
    tail = (0.3, 0.1, 1.0, 0.1)

    # A round-1 step within the tolerance of the clip may go either way
    for first in (2.0 - tolerance / 2, 2.0 + tolerance / 2, -2.0 - tolerance / 2):
        for ion_clipped in (False, True):
            motion, ion = motion_case([(first, 0.2, 1.0, 0.1), tail], ion_clipped)
            assert pm.compare_motion(context, 0, ion, motion) == [], (first, ion_clipped)

    # A round-1 step well away from the clip decides the flag
    for first in (1.5, 2.0 - 2 * tolerance, 2.0 + 2 * tolerance, 2.5):
        clipped = first > 2.0
        motion, ion = motion_case([(0.2, first, 1.0, 0.1), tail], clipped)
        assert motion.clipped == clipped
        assert pm.compare_motion(context, 0, ion, motion) == [], first
        motion, ion = motion_case([(0.2, first, 1.0, 0.1), tail], not clipped)
        assert pm.compare_motion(context, 0, ion, motion) == \
            [f"ion 0: motion clipped {int(not clipped)}, model {int(clipped)}"], first

    # A clear clip decides the flag even where a width ends on the band edge
    motion, ion = motion_case([(-5.0, 0.2, 1.0, 0.1), (-1.125, 0.1, 1.0, 0.1)], False)
    assert motion.moves[1][0] == pytest.approx(3.125) and motion.clipped
    assert pm.compare_motion(context, 0, ion, motion) == ["ion 0: motion clipped 0, model 1"]

    # A width before the band within the tolerance of its edge may go either way
    for edge_step in (2.5 - tolerance / 2, 2.5 + tolerance / 2):
        for ion_clipped in (False, True):
            motion, ion = motion_case([(1.0, 0.2, 1.0, 0.1), (edge_step - 1.0, 0.1, 1.0, 0.1)],
                                      ion_clipped)
            assert pm.compare_motion(context, 0, ion, motion) == [], (edge_step, ion_clipped)


def test_compare_motion_singular_last_round():
    context = SimpleNamespace(psf_widths=(0x28,) * 4, motion_converge=0x40)
    tolerance = pm.MOTION_TOLERANCE
    cases = Counter()

    # A clip in round 1 stays reported after a singular round 2
    for first, clipped in ((2.5, True), (1.5, False), (-2.0 - 2 * tolerance, True)):
        motion, ion = motion_case([(first, 0.2, 1.0, 0.1), None], clipped)
        assert motion.step is None and motion.clipped == clipped and not motion.converged
        assert pm.compare_motion(context, 0, ion, motion, cases=cases) == [], first
        motion, ion = motion_case([(first, 0.2, 1.0, 0.1), None], not clipped)
        assert pm.compare_motion(context, 0, ion, motion) == \
            [f"ion 0: motion clipped {int(not clipped)}, model {int(clipped)}"], first
    assert cases == {"singular last round": 3, "clip before a singular last round": 2}

    # A round-1 step within the tolerance of the clip may go either way
    for first in (2.0 - tolerance / 2, -2.0 + tolerance / 2):
        for ion_clipped in (False, True):
            motion, ion = motion_case([(first, 0.2, 1.0, 0.1), None], ion_clipped)
            assert pm.compare_motion(context, 0, ion, motion) == [], (first, ion_clipped)

    # Converged is clear after a singular last round, however small the round-1 step
    motion, ion = motion_case([(0.001, 0.001, 1.0, 0.1), None], False, ion_converged=True)
    assert pm.compare_motion(context, 0, ion, motion) == \
        ["ion 0: motion converged 1, model 0 (last round singular)"]

    # Two singular rounds report neither flag
    motion, ion = motion_case([None, None], True)
    assert not motion.clipped
    assert pm.compare_motion(context, 0, ion, motion) == ["ion 0: motion clipped 1, model 0"]


def test_width_singular_and_saturated():
    scene = moving_ion(40, 1.5, 3000, 5, 1.0, 0.5)
    pix, valid = scene.windows[0]
    keep = np.zeros_like(valid)
    keep[4, 4] = True
    cfg = estimating(scene.cfg)
    result = fm.fit_frame(scene.ions, [(pix * keep, keep)], cfg)[0]
    est = result.motion
    assert result.singular and est.singular and not est.converged and not est.clipped
    assert est.steps == [None, None] and est.moves == [None, None]
    assert (est.sx, est.sy) == (cfg.sigma(0) ** 2, cfg.sigma(0) ** 2)
    assert est.saturated

    # Only invalid pixels inside the frame window count as saturated
    edge = moving_ion(41, 1.5, 3000, 5, 1.0, 0.5, width=32)
    edge.ions[0].x = 1
    edge.windows[0] = ff.cut_window(edge.codes, 1, edge.ions[0].y, 9)
    assert not edge.windows[0][1].all()
    est = fm.fit_frame(edge.ions, edge.windows, estimating(edge.cfg))[0].motion
    assert est.estimated and not est.saturated
    pix, valid = edge.windows[0]
    valid = valid.copy()
    valid[4, 6] = False
    est = fm.fit_frame(edge.ions, [(pix, valid)], estimating(edge.cfg))[0].motion
    assert est.saturated and not est.singular


def test_width_clip_before_singular_round():
    # A saturated ion of width 1.2 fitted as 2.0 shrinks past the clip, then sees too little light
    scene = moving_ion(42, 1.2, 1e6, 2, 0.0, 0.0)
    cfg = estimating(fm.FitConfig(**{**scene.cfg.__dict__, "psf_code": (0x20,) * 4}))
    result = fm.fit_frame(scene.ions, scene.windows, cfg)[0]
    est = result.motion
    first = est.steps[0]
    assert not result.singular and est.steps[1] is None and est.moves[1] is None
    assert max(abs(first[0]), abs(first[1])) > fm.WIDTH_STEP_LIMIT + 1.0
    assert est.moves[0] == pytest.approx((2.0, 2.0)) and (est.sx, est.sy) == (2.0, 2.0)
    assert est.clipped and est.singular and est.saturated and not est.converged
    assert est.step is None and est.moved is None


def test_width_scheme_damping():
    rng = np.random.default_rng(42)
    scene = ms.moving_scene(rng, 48, 24, [17.3, 21.2, 38.2], [12.2, 11.8, 12.4],
                            [3000, 2500, 2500], 1.5, 6, [1.0, 0.5, 1.2], [0.2, 1.0, 2.5])
    cfg = estimating(scene.cfg)
    full = fm.fit_frame(scene.ions, scene.windows, cfg)
    coupled = fm.WidthScheme(damping=0.5, damp_coupled_only=True)
    half = fm.fit_frame(scene.ions, scene.windows, cfg, scheme=coupled)
    for i in (0, 1):
        assert np.allclose(half[i].motion.step, 0.5 * np.array(full[i].motion.step))
    assert half[2].motion.step == full[2].motion.step


def test_width_sums_saturate_without_their_factor():
    # Saturate every residual: each width sum, taken without A / 2^k, holds at Q20.11.
    # All its terms are positive, so the row-by-row limit gives min(total, limit).
    grid_x, grid_y = fm.window_grid(10, 10, 9)
    valid = np.ones((9, 9), dtype=bool)
    data = np.full((9, 9), 40000.0)
    limit = fm.RESIDUAL_SUM_RANGE[1]
    held = 0
    for sx, sy, amplitude in ((1.41, 2.3, 3.0), (4.22, 6.5, 250.0)):
        _, rhs = fm.width_normal_equations(data, valid, grid_x, grid_y, (10.2, 9.9),
                                           (sx, sy, amplitude, 0.0))
        shape = fm.elliptic_gaussian(grid_x, grid_y, 10.2, 9.9, sx, sy)
        residual = fm.RESIDUAL_RANGE[1]
        for value, variance, offset in ((rhs[0], sx, grid_x - 10.2), (rhs[1], sy, grid_y - 9.9)):
            shift = 2.0 ** np.ceil(np.log2(1.9 * variance))
            assert 1.9 <= shift / variance <= 3.8
            total = np.sum(shape * offset ** 2 * shift / (2 * variance ** 2) * residual)
            assert value * shift / amplitude == pytest.approx(min(total, limit), rel=1e-12)
            held += total > limit
        assert rhs[3] == limit
    assert held >= 1
