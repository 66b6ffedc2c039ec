# Matcher model checks

import numpy as np
import pytest
from scipy.signal import correlate2d

import match_model as mm

SIZES = (5, 7, 9)


def spot_frame(height, width, ions, sigma=1.2, amplitude=400.0, sky=20.0, seed=1):
    """Codes of Gaussian spots on a Poisson sky."""
    rng = np.random.default_rng(seed)
    yy, xx = np.mgrid[0:height, 0:width]
    image = np.full((height, width), sky)
    for x, y in ions:
        image += amplitude * np.exp(-((xx - x) ** 2 + (yy - y) ** 2) / (2 * sigma * sigma))
    return rng.poisson(image * 16).astype(np.int16)


def search_region(codes, cx, cy, size):
    """Edge-padded (zero) region that every placement of a template reads."""
    half = size // 2
    reach = half + mm.SEARCH
    padded = np.pad(codes.astype(np.int64), reach, mode="constant")
    return padded[cy:cy + 2 * reach + 1, cx:cx + 2 * reach + 1]


def random_template(rng, size):
    return rng.integers(-32768, 32768, size=(size, size))


@pytest.mark.parametrize("size", SIZES)
def test_raw_correlation(size):
    rng = np.random.default_rng(size)
    codes = rng.integers(-2000, 30000, size=(40, 60)).astype(np.int16)
    template = random_template(rng, size)
    for cx, cy in ((30, 20), (1, 1), (58, 38), (0, 39)):
        sums = mm.placement_sums(codes, cx, cy, template)
        region = search_region(codes, cx, cy, size)
        expected = correlate2d(region, template, mode="valid")
        assert np.array_equal(sums["sti"], expected.astype(np.float64))
        ones = np.ones_like(template)
        mask = search_region(np.ones_like(codes), cx, cy, size)
        assert np.array_equal(sums["n"], correlate2d(mask, ones, mode="valid"))
        assert np.array_equal(sums["st"], correlate2d(mask, template, mode="valid"))
        assert np.array_equal(sums["sii"], correlate2d(region * region, ones, mode="valid"))


@pytest.mark.parametrize("size", SIZES)
def test_masked_sums_exclude_flagged(size):
    rng = np.random.default_rng(10 + size)
    codes = rng.integers(-2000, 30000, size=(30, 30)).astype(np.int16)
    codes[rng.random(codes.shape) < 0.1] = mm.FLAG_HIGH
    codes[rng.random(codes.shape) < 0.05] = mm.FLAG_LOW
    template = random_template(rng, size)
    cx, cy = 15, 14
    sums = mm.placement_sums(codes, cx, cy, template)
    good = ~mm.flagged(codes.astype(np.int64))
    region = search_region(np.where(good, codes, 0), cx, cy, size)
    mask = search_region(good.astype(np.int64), cx, cy, size)
    assert np.array_equal(sums["sti"], correlate2d(region, template, mode="valid"))
    assert np.array_equal(sums["stt"], correlate2d(mask, template * template, mode="valid"))
    assert np.array_equal(sums["si"], correlate2d(region, np.ones_like(template), mode="valid"))


@pytest.mark.parametrize("size", SIZES)
def test_ncc_is_pearson(size):
    rng = np.random.default_rng(20 + size)
    codes = rng.integers(0, 5000, size=(32, 32)).astype(np.int16)
    template = random_template(rng, size)
    cx, cy = 16, 16
    score = mm.ncc(mm.placement_sums(codes, cx, cy, template))
    half = size // 2
    for dy in range(-3, 4):
        for dx in range(-3, 4):
            y0, x0 = cy + dy - half, cx + dx - half
            patch = codes[y0:y0 + size, x0:x0 + size].astype(np.float64)
            expected = np.corrcoef(patch.ravel(), template.ravel())[0, 1]
            assert score[dy + 3, dx + 3] == pytest.approx(expected, abs=1e-12)


def test_ncc_invariance_and_exact_match():
    rng = np.random.default_rng(30)
    codes = rng.integers(0, 3000, size=(24, 24)).astype(np.int16)
    template = codes[10:19, 8:17].astype(np.int64) * 3 - 500
    sums = mm.placement_sums(codes, 12, 14, template)
    score = mm.ncc(sums)
    assert score[3, 3] == pytest.approx(1.0, abs=1e-12)
    assert np.argmax(score) == 3 * 7 + 3


def test_flat_placements_score_zero():
    codes = np.full((20, 20), 100, dtype=np.int16)
    template = mm.gaussian_template(7, 1.5)[:7, :7]
    assert np.all(mm.ncc(mm.placement_sums(codes, 10, 10, template)) == 0.0)
    rng = np.random.default_rng(31)
    codes = rng.integers(0, 3000, size=(20, 20)).astype(np.int16)
    assert np.all(mm.ncc(mm.placement_sums(codes, 10, 10, np.full((5, 5), -7))) == 0.0)

    # A single valid pixel has no variance either
    codes = np.full((20, 20), mm.FLAG_HIGH, dtype=np.int16)
    codes[10, 10] = 500
    assert np.all(mm.ncc(mm.placement_sums(codes, 10, 10, template)) == 0.0)


def test_placements_outside_window_excluded():
    codes = spot_frame(16, 16, [(0, 0)])
    cfg = mm.MatchConfig(species_count=1, tmpl_size=(7, 7, 7, 7))
    templates = [mm.gaussian_template(7, 1.2)] * 4
    _, ions, _ = mm.match_frame(codes, [(0, 0, 0, 320)], templates, cfg, -32768)
    assert ions[0].x == 0 and ions[0].y == 0
    assert ions[0].rows[0][0][:7] == [0, 0, 0, 0, 0, 0, 0]
    assert ions[0].rows[3][0][:7] == [0, 0, 0, 1, 1, 1, 1]


def test_close_candidates_keep_own_position():
    codes = spot_frame(48, 48, [(20, 20), (23, 23)], sigma=1.2, amplitude=600.0)
    cfg = mm.MatchConfig(species_count=1, tmpl_size=(9, 9, 9, 9))
    templates = [mm.gaussian_template(9, 1.2)] * 4
    candidates = [(20, 20, 0, 320), (23, 23, 0, 320)]
    _, ions, _ = mm.match_frame(codes, candidates, templates, cfg, 0)
    assert [(ion.x, ion.y) for ion in ions] == [(20, 20), (23, 23)]


def test_nearer_rule_ties_go_to_earlier_candidate():
    allowed_first = mm.allowed_placements([(10, 10), (12, 10)], 0, 32, 32)
    allowed_second = mm.allowed_placements([(10, 10), (12, 10)], 1, 32, 32)
    # Column x = 11 is equally far from both: it belongs to the first
    assert allowed_first[3, 4] and not allowed_second[3, 2]
    assert not allowed_first[3, 5] and allowed_second[3, 3]

    # Chebyshev distance: (11, 12) is 2 from both (10, 10) and (13, 12)
    allowed_first = mm.allowed_placements([(10, 10), (13, 12)], 0, 32, 32)
    allowed_second = mm.allowed_placements([(10, 10), (13, 12)], 1, 32, 32)
    assert allowed_first[5, 4] and not allowed_second[3, 1]
    assert not allowed_first[4, 5] and allowed_second[2, 2]


def test_config_clamps():
    cfg = mm.MatchConfig(species_count=0, tmpl_size=(0, 6, 8, 15))
    assert cfg.species() == 1 and [cfg.size(s) for s in range(4)] == [5, 5, 7, 9]
    assert mm.MatchConfig(species_count=7).species() == 4


def test_margin_and_absent_species():
    codes = spot_frame(32, 32, [(16, 16)])
    cfg = mm.MatchConfig(species_count=1, tmpl_size=(9, 9, 9, 9))
    templates = [mm.gaussian_template(9, 1.2)] * 4
    _, ions, _ = mm.match_frame(codes, [(16, 16, 0, 320)], templates, cfg, 0)
    ion = ions[0]
    assert ion.scores[1:] == [mm.SCORE_ABSENT] * 3
    assert ion.margin == min(ion.best_score + mm.SCORE_ONE, 0x7FFF)


def test_ion_cap():
    height, width = 64, 96
    spots = [(6 + 7 * (k % 12), 6 + 7 * (k // 12)) for k in range(72)]
    codes = spot_frame(height, width, spots)
    cfg = mm.MatchConfig(species_count=1, tmpl_size=(5, 5, 5, 5))
    templates = [mm.gaussian_template(5, 1.2)] * 4
    candidates = sorted(((x, y, 0, 320) for x, y in spots), key=lambda c: (c[1], c[0]))
    _, ions, overflow = mm.match_frame(codes, candidates, templates, cfg, 0)
    assert overflow and len(ions) == mm.MAX_IONS
