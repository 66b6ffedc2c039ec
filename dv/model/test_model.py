# Reference model checks

import itertools
import os
import re
import time

import numpy as np
import pytest
from scipy import ndimage

import frames
import pxt_model as pm

HERE = os.path.dirname(os.path.abspath(__file__))
REGS_HEADER = os.path.join(HERE, "..", "..", "include", "pxt_regs.h")


# Independent implementations

def brute_force_assign(cost, skip_site, skip_ion, ions):
    """Least cost over every order-preserving partial matching."""
    sites = len(cost)
    best = None
    for k in range(min(sites, ions) + 1):
        for chosen_sites in itertools.combinations(range(sites), k):
            for chosen_ions in itertools.combinations(range(ions), k):
                pairs = list(zip(chosen_sites, chosen_ions))
                if any(cost[i][j] == pm.COST_FORBIDDEN for i, j in pairs):
                    continue
                total = sum(cost[i][j] for i, j in pairs)
                total += (sites - k) * skip_site + (ions - k) * skip_ion
                if best is None or total < best:
                    best = total
    return best


def assignment_problems(cost, skip_site, skip_ion, match, total, ions=None):
    """Reasons why (match, total) is not a least-cost order-preserving matching."""
    problems = []
    sites = len(cost)
    if ions is None:
        ions = len(cost[0])
    pairs = [(i, j) for i, j in enumerate(match) if j is not None]
    used = [j for _, j in pairs]
    if len(match) != sites:
        problems.append("one entry per site expected")
    if len(set(used)) != len(used):
        problems.append("ion used twice")
    if used != sorted(used):
        problems.append("chain order broken")
    if any(not 0 <= j < ions for j in used):
        problems.append("ion index out of range")
    if problems:
        return problems
    if any(cost[i][j] == pm.COST_FORBIDDEN for i, j in pairs):
        problems.append("forbidden pair used")
    own = sum(cost[i][j] for i, j in pairs)
    own += (sites - len(pairs)) * skip_site + (ions - len(pairs)) * skip_ion
    if own != total:
        problems.append(f"matching costs {own}, reported {total}")
    best = brute_force_assign(cost, skip_site, skip_ion, ions)
    if total != best:
        problems.append(f"reported {total}, least is {best}")
    return problems


def reference_convert(raw, offset, gain):
    q = ((raw - offset) * gain + 128) // 256
    if raw == 0xFFFF or q > 32766:
        return 32767
    if q < -32767:
        return -32768
    return q


def exact_integers(values):
    rounded = np.rint(values)
    assert np.array_equal(rounded, values), "filter sum not an exact integer"
    return rounded.astype(np.int64)


def reference_detect(codes, box_width, taps, threshold):
    p = np.asarray(codes, dtype=np.int64)
    height, width = p.shape
    reciprocal = round(65536 / box_width ** 2)
    box = exact_integers(ndimage.correlate(p.astype(float), np.ones((box_width, box_width)),
                                           mode="nearest"))
    background = np.clip((box * reciprocal + 32768) // 65536, -32768, 32767)
    difference = np.clip(p - background, -32768, 32767)
    g0, g1, g2, g3 = taps
    kernel = np.array([g3, g2, g1, g0, g1, g2, g3], dtype=float)
    h = exact_integers(ndimage.correlate1d(difference.astype(float), kernel, axis=1,
                                           mode="nearest"))
    h = (h + 128) // 256
    f = exact_integers(ndimage.correlate1d(h.astype(float), kernel, axis=0, mode="nearest"))
    f = (f + 128) // 256

    found = []
    for y in range(height):
        for x in range(width):
            value = f[y, x]
            if value <= threshold:
                continue
            peak = True
            for dy in (-1, 0, 1):
                for dx in (-1, 0, 1):
                    ny, nx = y + dy, x + dx
                    if (dy, dx) == (0, 0) or not (0 <= ny < height and 0 <= nx < width):
                        continue
                    earlier = (ny, nx) < (y, x)
                    if earlier and not value > f[ny, nx]:
                        peak = False
                    if not earlier and not value >= f[ny, nx]:
                        peak = False
            if peak:
                found.append((x, y, int(value), int(background[y, x])))
    return found[:128], len(found) > 128


def load_templates(model, species=1, size=9):
    for k in range(species):
        coefficients = frames.template_coefficients(size, frames.SPECIES_SIGMA[k])
        for row in range(size):
            for col in range(size):
                addr = pm.TMPL_BASE + k * pm.TMPL_SPECIES_STRIDE + row * pm.TMPL_ROW_STRIDE + 4 * col
                assert not model.write(addr, int(coefficients[row, col]) & 0xFFFF)


def fresh_model(width=64, height=16, ion_count=8, slots=16, threshold=48, species=1, mode=0):
    model = pm.PxtModel()
    assert not model.write(pm.SH_WIN_SIZE, height << 16 | width)
    assert not model.write(pm.SH_MODE, 0x01000000 | species << 16 | ion_count << 8 | mode)
    assert not model.write(pm.CAL_OFFSET, frames.CAMERA_OFFSET)
    assert not model.write(pm.DET_THRESHOLD, threshold)
    assert not model.write(pm.RING_SLOTS, slots)
    load_templates(model, species)
    assert not model.write(pm.CTRL, pm.CTRL_ENABLE | pm.CTRL_COMMIT)
    load_templates(model, species)
    return model


def flat_frame(width=64, height=16, level=100):
    return np.full((height, width), level, dtype=np.uint16)


# Assignment

def test_dp_assign_against_brute_force():
    rng = np.random.default_rng(2001)
    cases = 0
    for sites in range(6):
        for ions in range(6):
            for _ in range(25):
                cost = rng.integers(0, 600, (sites, ions))
                cost[rng.random((sites, ions)) < 0.2] = pm.COST_FORBIDDEN
                # Few distinct values, so ties are common
                if rng.random() < 0.5:
                    cost = np.where(cost == pm.COST_FORBIDDEN, cost, cost // 200 * 100)
                skip_site = int(rng.integers(0, 400))
                skip_ion = int(rng.integers(0, 400))
                match, total = pm.dp_assign(cost, skip_site, skip_ion)
                problems = assignment_problems(cost.tolist(), skip_site, skip_ion, match,
                                               total, ions)
                assert not problems, (cost, skip_site, skip_ion, match, total, problems)
                cases += 1
    print(f"dp_assign matched brute force on {cases} cases")


def test_dp_assign_checker_catches_wrong_answers():
    cost = [[10, 500], [500, 10]]
    assert not assignment_problems(cost, 100, 100, [0, 1], 20)
    assert assignment_problems(cost, 100, 100, [1, 0], 20)
    assert assignment_problems(cost, 100, 100, [0, None], 110)
    assert assignment_problems(cost, 100, 100, [0, 1], 21)
    assert assignment_problems(cost, 100, 100, [1, 1], 20)


def test_dp_assign_tie_rule():
    # M against B: the site takes the later of two equal ions
    assert pm.dp_assign([[5, 5]], 100, 100) == ([1], 105)
    # M against A: the later site takes the ion
    assert pm.dp_assign([[5], [5]], 100, 100) == ([None, 0], 105)
    # A against B on a forbidden pair leaves both unmatched
    assert pm.dp_assign([[pm.COST_FORBIDDEN]], 7, 7) == ([None], 14)
    # With no sites every ion is skipped
    assert pm.dp_assign([], 100, 30, ions=3) == ([], 90)
    assert pm.dp_assign(np.zeros((0, 2), dtype=int), 100, 30) == ([], 60)
    # Matching at equal total cost is preferred to skipping both
    assert pm.dp_assign([[200]], 100, 100) == ([0], 200)


def test_dp_assign_full_size_sum():
    cost = [[pm.COST_FORBIDDEN] * 64 for _ in range(64)]
    match, total = pm.dp_assign(cost, 0xFFFF, 0xFFFF)
    assert match == [None] * 64
    assert total == 128 * 0xFFFF < 1 << 24


# Conversion

def test_convert_against_formula():
    rng = np.random.default_rng(2002)
    raw = np.concatenate([rng.integers(0, 65536, 4000), [0, 1, 0xFFFE, 0xFFFF]])
    checked = 0
    for offset, gain in [(0, 0x1000), (100, 0x1000), (0xFFFF, 0xFFFF), (0, 0xFFFF),
                         (40000, 0x0800), (1, 1)] + [
                            (int(rng.integers(0, 65536)), int(rng.integers(0, 65536)))
                            for _ in range(6)]:
        codes = pm.convert(raw, offset, gain)
        assert codes.dtype == np.int16
        expected = [reference_convert(int(r), offset, gain) for r in raw]
        assert codes.tolist() == expected, (offset, gain)
        checked += raw.size
    print(f"convert matched the formula on {checked} pixels")


def test_convert_check_can_fail():
    raw = np.arange(0, 65536, 97)
    wrong = [((int(r) - 100) * 0x1000) // 256 for r in raw]
    assert pm.convert(raw, 100, 0x1000).tolist() != wrong
    # Rounding without the +128 differs for an odd gain
    wrong = [min(max(((int(r) - 3) * 0x1001) // 256, -32768), 32767) for r in raw]
    assert pm.convert(raw, 3, 0x1001).tolist() != wrong


def test_convert_saturation_codes():
    codes = pm.convert([0xFFFF, 0xFFFE, 0, 40000], 0, 0x1000)
    assert codes.tolist() == [32767, 32767, 0, 32767]
    assert pm.convert([0], 40000, 0x1000).tolist() == [-32768]
    assert pm.flagged_count(codes) == 3


# Detector

DETECT_CASES = [
    ("chain", {}, 15, 0x060F1B22, 48),
    ("crystal", {}, 9, 0x060F1B22, 40),
    ("dark", {}, 15, 0x060F1B22, 48),
    ("close_pair", {}, 7, 0x081020FF, 100),
    ("edge", {}, 15, 0x060F1B22, 48),
    ("edge", {}, 3, 0x060F1B22, 20),
    ("saturated", {}, 15, 0x060F1B22, 48),
    ("chain", {"n_ions": 20}, 5, 0xFFFFFFFF, -200),
    ("crystal", {"rows": 3, "columns": 4}, 13, 0x01020304, -2),
]


@pytest.mark.parametrize("scene,options,box_width,taps,threshold", DETECT_CASES)
def test_detect_against_reference(scene, options, box_width, taps, threshold):
    raw_frames, truths = frames.make_scene(scene, n_frames=2, **options)
    for raw in raw_frames:
        codes = pm.convert(raw, frames.CAMERA_OFFSET, 0x1000)
        got = pm.detect(codes, box_width, taps, threshold)
        expected = reference_detect(codes, box_width, pm.unpack_taps(taps), threshold)
        assert got == expected
        print(f"{scene} box {box_width}: {len(got[0])} candidates, overflow {got[1]}")


def test_detect_saturation_codes_at_numeric_value():
    codes = np.zeros((16, 32), dtype=np.int16)
    codes[8, 10] = 32767
    codes[4, 20] = -32768
    got = pm.detect(codes, 3, 0x060F1B22, 0)
    assert got == reference_detect(codes, 3, pm.unpack_taps(0x060F1B22), 0)
    assert (10, 8) in [(x, y) for x, y, _, _ in got[0]]
    # The stored bit pattern gives the same answer
    assert pm.detect(codes.view(np.uint16), 3, 0x060F1B22, 0) == got


def test_detect_plateau_tie():
    codes = np.zeros((16, 32), dtype=np.int16)
    codes[8, 10:12] = 4000
    candidates, overflow = pm.detect(codes, 15, 0x060F1B22, 10)
    assert [(x, y) for x, y, _, _ in candidates] == [(10, 8)]
    assert not overflow
    assert (candidates, overflow) == reference_detect(codes, 15, pm.unpack_taps(0x060F1B22), 10)


def test_detect_candidate_cap():
    rng = np.random.default_rng(2003)
    codes = rng.integers(-2000, 2000, (32, 128)).astype(np.int16)
    candidates, overflow = pm.detect(codes, 3, 0x000000FF, -1000)
    assert overflow and len(candidates) == 128
    assert (candidates, overflow) == reference_detect(codes, 3, (255, 0, 0, 0), -1000)


def test_detect_check_can_fail():
    raw_frames, _ = frames.make_scene("chain", n_frames=1)
    codes = pm.convert(raw_frames[0], frames.CAMERA_OFFSET, 0x1000)
    expected = reference_detect(codes, 15, pm.unpack_taps(0x060F1B22), 20)
    assert pm.detect(codes, 13, 0x060F1B22, 20) != expected
    assert pm.detect(codes, 15, 0x060F1B21, 20) != expected


def test_box_reciprocals():
    for box_width, reciprocal in pm.BOX_RECIPROCAL.items():
        assert reciprocal == round(65536 / box_width ** 2)


def test_detect_speed():
    raw_frames, _ = frames.make_scene("chain", n_frames=1)
    model = fresh_model(width=128, height=32)
    start = time.perf_counter()
    model.push_frame(raw_frames[0])
    elapsed = time.perf_counter() - start
    print(f"one 128x32 frame through the model in {elapsed * 1000:.1f} ms")
    assert elapsed < 0.5
    assert len(model.records()) == 1


# Frame generator

def test_psf_integral_against_numerical_sum():
    steps = 64
    for x, y, sigma in [(10.3, 6.7, 1.2), (0.2, 3.9, 2.0), (15.5, 0.0, 1.6)]:
        fractions = frames.pixel_fractions(x, y, sigma, 12, 20)
        offsets = (np.arange(steps) + 0.5) / steps - 0.5
        numeric = np.zeros_like(fractions)
        for py in range(12):
            for px in range(20):
                gx = px + offsets[None, :] - x
                gy = py + offsets[:, None] - y
                density = np.exp(-(gx ** 2 + gy ** 2) / (2 * sigma ** 2)) / (2 * np.pi * sigma ** 2)
                numeric[py, px] = density.sum() / steps ** 2
        assert np.max(np.abs(fractions - numeric)) < 2e-5
        wrong = frames.pixel_fractions(x, y, sigma * 1.05, 12, 20)
        assert np.max(np.abs(wrong - numeric)) > 1e-3
    whole = frames.pixel_fractions(32.0, 32.0, 1.7, 64, 64)
    assert abs(whole.sum() - 1.0) < 1e-9


def test_scenes_deterministic_and_in_range():
    for name in frames.SCENES:
        first, truth = frames.make_scene(name, n_frames=2)
        again, _ = frames.make_scene(name, n_frames=2)
        assert all(np.array_equal(a, b) for a, b in zip(first, again))
        assert first[0].dtype == np.uint16
        sigmas = frames.ion_sigmas(truth[0])
        assert np.all((1.2 <= sigmas) & (sigmas <= 2.0))
        assert 2.0 <= truth[0].background <= 20.0
        print(f"{name}: {first[0].shape}, {len(truth[0].x)} ions")
    saturated, _ = frames.make_scene("saturated", n_frames=1)
    assert saturated[0].max() == 65535


# Registers

def test_register_resets():
    model = pm.PxtModel()
    expected = {
        pm.ID: 0x50585431, pm.VERSION: 0x00010003, pm.CTRL: 0, pm.STATUS: 0,
        pm.SH_MODE: 0x01010100, pm.SH_TMPL: 0x9999, pm.SH_PSF: 0x18181818,
        pm.SH_WIN_SIZE: 0x00400080, pm.ACT_MODE: 0x01010100, pm.ACT_WIN_SIZE: 0x00400080,
        pm.CAL_GAIN: 0x1000, pm.DET_BOX: 15, pm.DET_TAPS: 0x060F1B22,
        pm.DET_THRESHOLD: 0x400, pm.MATCH_THRESHOLD: 0x4000, pm.TRACK_GAIN: 0x4080,
        pm.TRACK_COAST: 0x03030303, pm.ASSIGN_SKIP: 0x01000100, pm.ACQUIRE: 0x00030800,
        pm.REORDER: 0x00020800, pm.FIT_CONVERGE: 0x10, pm.RING_SLOTS: 2,
        pm.GATE_BASE: 0xFFFF, pm.GATE_BASE + 4 * 63: 0xFFFF, 0x100: 0, 0x144: 0, 0x148: 0,
        pm.MOTION_BASE_BASE: 0, pm.MOTION_BASE_BASE + 12: 0, pm.MOTION_CTRL: 0,
        pm.MOTION_RATE: 0x3333, pm.MOTION_CONVERGE: 0x40, pm.MOTION_LIMIT_BASE: 0x40,
        pm.MOTION_LIMIT_BASE + 12: 0x40,
        pm.SH_ROT_CENTER_X: 0, pm.SH_ROT_CENTER_Y: 0, pm.SH_ROT_STEP: 0, pm.ACT_ROT_CENTER_X: 0,
        pm.ACT_ROT_CENTER_Y: 0, pm.ACT_ROT_STEP: 0, pm.ROT_GAIN: 0x20, pm.ROT_MIN: 3,
        pm.ROT_LIMIT: 0x040000, pm.ROT_RESIDUAL: 0x0100, pm.ROT_COAST: 3, pm.ROT_ANGLE: 0,
        pm.ROT_RATE: 0, 0x14C: 0, 0x150: 0, 0x154: 0,
    }
    for addr, value in expected.items():
        assert model.read(addr) == (value, False), hex(addr)
    for addr in (0x018, 0x03C, 0x158, 0x1DC, 0x20C, 0x3FC, 0x500, 0x1240, 0x1024, 0x1FFC, 0x2000,
                 0x002):
        assert model.read(addr) == (0, True), hex(addr)
    assert model.read(0x1000) == (0, False)


def test_register_refusals():
    model = pm.PxtModel()
    refused = [
        (pm.SH_MODE, 0x01010000), (pm.SH_MODE, 0x01014100), (pm.SH_MODE, 0x01050100),
        (pm.SH_MODE, 0x05010100), (pm.SH_TMPL, 0x9996), (pm.SH_WIN_SIZE, 0x0040000F),
        (pm.SH_WIN_SIZE, 0x00400201), (pm.SH_WIN_SIZE, 0x00070080), (pm.SH_WIN_SIZE, 0x00810080),
        (pm.DET_BOX, 4), (pm.DET_BOX, 1), (pm.RING_BASE, 0x400), (pm.RING_SLOTS, 1),
        (pm.RING_TAIL, 2), (pm.ID, 0), (pm.STATUS, 0), (pm.ACT_MODE, 0x01010100),
        (pm.RING_HEAD, 0), (0x100, 0), (0x1240, 0), (0x018, 0),
        (pm.MOTION_CTRL, 0x0F03), (pm.MOTION_RATE, 0x3833), (pm.MOTION_RATE, 0xF333),
        (pm.SH_MODE, 0x01010103), (pm.ROT_MIN, 0), (pm.ROT_MIN, 65), (pm.ROT_MIN, 0x7F),
        (pm.ROT_MIN, 0x80), (pm.ROT_COAST, 0), (pm.ROT_COAST, 0x30), (pm.ROT_ANGLE, 1),
        (pm.ROT_RATE, 1), (pm.ACT_ROT_STEP, 1), (0x14C, 0), (0x154, 0),
    ]
    for addr, value in refused:
        before = model.read(addr)
        assert model.write(addr, value), hex(addr)
        assert model.read(addr) == before
    assert model.write(pm.DET_BOX, 7, strb=0x7)
    assert model.read(pm.DET_BOX)[0] == 15
    assert not model.write(pm.SH_MODE, 0x04044001)
    assert not model.write(pm.RING_BASE, 0x8000_0800)
    assert not model.write(pm.MOTION_CTRL, 0xFFFF_FF02)
    assert model.read(pm.MOTION_CTRL)[0] == 0x0F02
    assert not model.write(pm.MOTION_RATE, 0x7777_7707)
    assert model.read(pm.MOTION_RATE)[0] == 0x7707
    assert not model.write(pm.MOTION_LIMIT_BASE + 8, 0xFFFF_FFFF)
    assert model.read(pm.MOTION_LIMIT_BASE + 8)[0] == 0x7FFF
    assert not model.write(pm.SH_MODE, 0x01010102)
    assert not model.write(pm.ROT_MIN, 0xFFFF_FF40)
    assert model.read(pm.ROT_MIN)[0] == 64
    assert not model.write(pm.ROT_COAST, 0xFFFF_FFF1)
    assert model.read(pm.ROT_COAST)[0] == 1
    assert not model.write(pm.ROT_GAIN, 0xFFFF_FFFF)
    assert model.read(pm.ROT_GAIN)[0] == 0xFF
    assert not model.write(pm.ROT_LIMIT, 0xFFFF_FFFF)
    assert model.read(pm.ROT_LIMIT)[0] == 0x7FFFFF
    assert not model.write(pm.ROT_RESIDUAL, 0xFFFF_FFFF)
    assert model.read(pm.ROT_RESIDUAL)[0] == 0xFFFF
    for addr in (pm.SH_ROT_CENTER_X, pm.SH_ROT_CENTER_Y, pm.SH_ROT_STEP):
        assert not model.write(addr, 0xFFFF_FFFF)
        assert model.read(addr)[0] == 0xFFFFFF
        assert model.read(addr + pm.ACTIVE_OFFSET)[0] == 0

    # Ring geometry is refused while enabled
    assert not model.write(pm.CTRL, pm.CTRL_ENABLE)
    assert model.write(pm.RING_BASE, 0x1000)
    assert model.write(pm.RING_SLOTS, 8)
    assert not model.write(pm.RING_TAIL, 1)
    assert model.read(pm.RING_TAIL)[0] == 1


def test_irq_status_w1c():
    model = fresh_model()
    model.write(pm.IRQ_ENABLE, pm.IRQ_FRAME_DONE)
    model.push_frame(flat_frame())
    assert model.read(pm.IRQ_STATUS)[0] == pm.IRQ_FRAME_DONE
    assert model.irq() == 1
    model.write(pm.IRQ_STATUS, pm.IRQ_MALFORMED)
    assert model.irq() == 1
    model.write(pm.IRQ_STATUS, pm.IRQ_FRAME_DONE)
    assert model.irq() == 0 and model.read(pm.IRQ_STATUS)[0] == 0


def test_register_header_addresses():
    text = open(REGS_HEADER).read()
    defined = dict(re.findall(r"#define PXT_(\w+)\s+0x([0-9A-Fa-f]+)u", text))
    for name in ("CTRL", "STATUS", "IRQ_STATUS", "IRQ_ENABLE", "SH_MODE", "SH_TMPL",
                 "SH_PSF", "SH_WIN_ORIGIN", "SH_WIN_SIZE", "ACT_MODE", "ACT_WIN_SIZE",
                 "CAL_CTRL", "CAL_OFFSET", "CAL_GAIN", "DET_BOX", "DET_TAPS",
                 "DET_THRESHOLD", "MATCH_THRESHOLD", "TRACK_GAIN", "TRACK_COAST",
                 "ASSIGN_SKIP", "ACQUIRE", "REORDER", "FIT_CONVERGE", "RING_BASE",
                 "RING_SLOTS", "RING_HEAD", "RING_TAIL", "GATE_BASE", "TMPL_BASE",
                 "TMPL_END", "ID_VALUE", "VERSION_VALUE", "MOTION_CTRL", "MOTION_RATE",
                 "MOTION_CONVERGE", "SH_ROT_CENTER_X", "SH_ROT_CENTER_Y", "SH_ROT_STEP",
                 "ACT_ROT_CENTER_X", "ACT_ROT_CENTER_Y", "ACT_ROT_STEP", "ROT_GAIN", "ROT_MIN",
                 "ROT_LIMIT", "ROT_RESIDUAL", "ROT_COAST", "ROT_ANGLE", "ROT_RATE"):
        assert int(defined[name], 16) == getattr(pm, name), name
    for name in ("ROT_GAIN", "ROT_MIN", "ROT_LIMIT", "ROT_RESIDUAL", "ROT_COAST"):
        reset, mask, _ = pm.LIVE_REGISTERS[getattr(pm, name)]
        assert (int(defined[name + "_RESET"], 16), int(defined[name + "_MASK"], 16)) == (reset, mask), name
    for name, addr in zip(pm.COUNTER_NAMES, sorted(pm.COUNTER_ADDRESSES)):
        assert int(defined[name], 16) == addr, name


def test_version_and_status_fields_follow_the_header():
    text = open(REGS_HEADER).read()
    defined = {name: int(value, 0) for name, value in
               re.findall(r"#define PXT_(\w+)\s+\(?(0x[0-9A-Fa-f]+|\d+)u?", text)}
    assert defined["STATUS_RING_BUSY"] == 1 and "(1u << 3)" in text
    version = pm.PxtModel().read(pm.VERSION)[0]
    major = (version & defined["VERSION_MAJOR_MASK"]) >> defined["VERSION_MAJOR_SHIFT"]
    minor = (version & defined["VERSION_MINOR_MASK"]) >> defined["VERSION_MINOR_SHIFT"]
    assert (major, minor) == (1, 3)


def test_ring_busy_while_a_frame_is_received():
    model = fresh_model()
    beats = frames.frame_beats(flat_frame())
    model.push_beats(beats[:10])
    assert model.read(pm.STATUS)[0] & pm.STATUS_RING_BUSY
    model.push_beats(beats[10:])
    assert not model.read(pm.STATUS)[0] & pm.STATUS_RING_BUSY


# Framing

@pytest.mark.parametrize("cause,code,counter", [
    ("short_line", pm.ERR_SHORT_LINE, "CNT_ABORT_SHORT_LINE"),
    ("long_line", pm.ERR_LONG_LINE, "CNT_ABORT_LONG_LINE"),
    ("sof_mid_line", pm.ERR_SOF_MID_LINE, "CNT_ABORT_SOF_MID_LINE"),
    ("line_count", pm.ERR_LINE_COUNT, "CNT_ABORT_LINE_COUNT"),
])
def test_malformed_frame(cause, code, counter):
    model = fresh_model()
    frame = flat_frame()
    model.push_beats(frames.malformed_beats(frame, cause, line=3))
    model.push_frame(frame)
    counts = model.counters()
    assert counts[counter] == 1
    assert counts["CNT_FRAMES_SEEN"] == 2 and counts["CNT_FRAMES_ACCEPTED"] == 1
    assert model.events()[0] == pm.make_event(pm.EV_ERROR, code, 0)
    assert [(slot, num) for slot, num, _ in model.records()] == [(0, 1)]
    assert model.read(pm.IRQ_STATUS)[0] & pm.IRQ_MALFORMED
    print(f"{cause}: {counts[counter]} abort, record of frame 1 only")


def test_missing_start_counted_once():
    model = fresh_model()
    frame = flat_frame()
    model.push_beats(frames.malformed_beats(frame, "missing_start"))
    assert model.counters()["CNT_ABORT_MISSING_START"] == 1
    assert model.events() == [pm.make_event(pm.EV_ERROR, pm.ERR_MISSING_START, 0)]

    # A line past HEIGHT is a missing start numbered after the frame
    model.push_frame(frame)
    model.push_beats(frames.frame_beats(frame)[:64] * [1, 0, 1])
    assert model.counters()["CNT_ABORT_MISSING_START"] == 2
    assert model.events()[-1] == pm.make_event(pm.EV_ERROR, pm.ERR_MISSING_START, 1)


def test_disabled_discards_everything():
    model = fresh_model()
    model.write(pm.CTRL, 0)
    model.push_frame(flat_frame())
    model.push_beats(frames.malformed_beats(flat_frame(), "missing_start"))
    assert all(value == 0 for value in model.counters().values())
    assert model.events() == [] and model.records() == []


def test_commit_waits_for_frame_boundary():
    model = fresh_model()
    beats = frames.frame_beats(flat_frame())
    model.push_beats(beats[:100])
    assert model.read(pm.STATUS)[0] & 0x3 == 0x2
    model.write(pm.SH_WIN_SIZE, 16 << 16 | 32)
    model.write(pm.CTRL, pm.CTRL_ENABLE | pm.CTRL_COMMIT)
    assert model.read(pm.CTRL)[0] == 0x3
    assert model.read(pm.ACT_WIN_SIZE)[0] == 16 << 16 | 64
    model.push_beats(beats[100:])
    assert model.read(pm.ACT_WIN_SIZE)[0] == 16 << 16 | 32
    assert model.read(pm.CTRL)[0] == 0x1
    model.push_frame(flat_frame(width=32))
    assert model.counters()["CNT_FRAMES_ACCEPTED"] == 2


def test_flagged_pixels_counted_as_written():
    model = fresh_model()
    frame = flat_frame()
    frame[0, :10] = 0xFFFF
    frame[5, 3] = 0xFFFF
    model.push_beats(frames.malformed_beats(frame, "short_line", line=2))
    assert model.counters()["CNT_FLAGGED_PIXELS"] == 10
    model.push_beats(frames.frame_beats(frame)[:64 * 5 + 4])
    assert model.read(0x11C)[0] == 21


# Tracking and records

def test_tracker_update_arithmetic():
    tracker = pm.Tracker()
    config = pm.TrackConfig(mode=0, ion_count=2, width=64, height=16)
    params = pm.TrackParams()
    first = tracker.process(0, config, params, [pm.Ion(x=10 * 256, y=2048)])
    assert first.status & pm.STATUS_TRACKS_CLEARED
    assert first.total_cost == 0x100 and first.words[1] >> 16 == 0x100
    assert first.words[5] >> 40 & 0xFF == pm.FLAG_PRESENT | pm.FLAG_NEW | pm.FLAG_UNFITTED
    assert first.words[7] == 1 << 32 | pm.FLAG_EMPTY << 40
    second = tracker.process(1, config, params, [pm.Ion(x=11 * 256, y=2048)])
    assert (tracker.tracks[0].x, tracker.tracks[0].vx) == (2688, 64)
    assert second.total_cost == (256 * 256) >> 12
    tracker.process(2, config, params, [pm.Ion(x=12 * 256, y=2048)])
    assert (tracker.tracks[0].x, tracker.tracks[0].vx) == (2912, 144)


def test_dark_ion_lost_and_found():
    raw_frames, truths = frames.make_scene("dark", n_frames=10)
    model = fresh_model(width=128, height=32, ion_count=5)
    for raw in raw_frames:
        model.push_frame(raw)
    records = model.records()
    assert len(records) == 10
    lost = [pm.decode_event(e) for e in model.events() if e >> 60 == pm.EV_ION_LOST]
    # Dark from frame 3, coasting three frames, lost in frame 6
    assert lost == [(pm.EV_ION_LOST, 0, 2, 6)]
    assert model.counters()["CNT_IONS_LOST"] == 1
    for frame_num in (3, 4, 5):
        entry = records[frame_num][2][5 + 2 * 2]
        assert entry >> 40 & 0xFF == pm.FLAG_COASTING | pm.FLAG_SPECIES_CONFIRMED
        assert entry >> 48 & 0xFF == frame_num - 2
    held = [words[0] >> 40 & 0xFF for _, _, words in records]
    assert held == [5, 5, 5, 5, 5, 5, 4, 4, 5, 5]
    entry = records[8][2][5 + 2 * 2]
    flags = pm.FLAG_PRESENT | pm.FLAG_NEW | pm.FLAG_UNFITTED | pm.FLAG_COASTING | pm.FLAG_EMPTY
    assert entry >> 40 & flags == pm.FLAG_PRESENT | pm.FLAG_NEW
    print("dark ion coasted, was lost in frame 6 and came back as new in frame 8")


def test_ring_full_and_write_error():
    model = fresh_model(slots=3)
    for _ in range(3):
        model.push_frame(flat_frame())
    assert [slot for slot, _, _ in model.records()] == [0, 1]
    assert model.counters()["CNT_RECORD_OVERFLOW"] == 1
    model.write(pm.RING_TAIL, 2)
    model.fail_record_writes()
    model.push_frame(flat_frame())
    model.push_frame(flat_frame())
    assert [(slot, num) for slot, num, _ in model.records()] == [(0, 0), (1, 1), (2, 4)]
    assert model.events()[-2:] == [pm.make_event(pm.EV_ERROR, pm.ERR_WRITE, 3),
                                   pm.make_event(pm.EV_FRAME_DONE, 2, 4)]
    counts = model.counters()
    assert (counts["CNT_RECORDS"], counts["CNT_RECORD_OVERFLOW"], counts["CNT_WRITE_ERRORS"]) == (3, 2, 1)
    assert model.read(pm.RING_HEAD)[0] == 0


def test_chain_records_follow_truth():
    raw_frames, truths = frames.make_scene("chain", n_frames=6)
    model = fresh_model(width=128, height=32, ion_count=8)
    for raw in raw_frames:
        model.push_frame(raw)
    for (slot, frame_num, words), truth in zip(model.records(), truths):
        assert len(words) == 6 + 3 * 8
        assert words[4 + 2 * 8:] == [0] * 10
        assert words[0] & pm.MASK32 == frame_num
        x = np.array([(words[4 + 2 * n] & 0x3FFFF) / 256 for n in range(8)])
        assert np.max(np.abs(x - np.sort(truth.x))) < 1.0
    print("chain positions within a pixel of the truth")


# Events

def test_event_queue_merge_and_drop():
    done = [pm.make_event(pm.EV_FRAME_DONE, n, n) for n in range(10)]
    beats, dropped = pm.held_stream_events(done)
    assert beats == done[:8] and dropped == 2

    lost = [pm.make_event(pm.EV_ION_LOST, site, 20 + site) for site in range(3)]
    error = pm.make_event(pm.EV_ERROR, pm.ERR_SHORT_LINE, 30)
    raised = done[:8] + [lost[0], error, lost[1], lost[2], done[8]]
    beats, dropped = pm.held_stream_events(raised)
    assert dropped == 1
    assert beats == done[:8] + [lost[2] | 3 << 56, error | 1 << 56]

    # Merging never loses a state-changing event
    wrong = done[:8] + [lost[0], error]
    assert beats != wrong


def test_event_queue_schedule():
    done = [pm.make_event(pm.EV_FRAME_DONE, n, n) for n in range(12)]
    lost = pm.make_event(pm.EV_ION_LOST, 4, 40)
    raised = done[:9] + [lost] + done[9:]
    # One beat taken before the ninth frame done leaves room for it
    beats, dropped = pm.scheduled_events(raised, [0] * 8 + [1] + [0] * 4)
    assert dropped == 3
    assert beats == done[:9] + [lost | 1 << 56]
    # Draining ahead of every event never drops or merges
    beats, dropped = pm.scheduled_events(raised, [1] * len(raised))
    assert beats == raised and dropped == 0


def test_clear_on_ion_count_change():
    model = fresh_model(ion_count=4)
    model.push_frame(flat_frame())
    model.push_frame(flat_frame())
    model.write(pm.SH_MODE, 0x01010000 | 6 << 8)
    model.write(pm.CTRL, pm.CTRL_ENABLE | pm.CTRL_COMMIT)
    model.push_frame(flat_frame())
    statuses = [words[1] & 0xFF for _, _, words in model.records()]
    assert statuses == [pm.STATUS_TRACKS_CLEARED, 0, pm.STATUS_TRACKS_CLEARED]
    assert [len(words) for _, _, words in model.records()] == [18, 18, 24]
    assert model.records()[2][2][0] >> 32 & 0xFF == 6


def test_ion_overflow():
    rng = np.random.default_rng(2004)
    frame = (1000 + rng.integers(0, 400, (16, 64))).astype(np.uint16)
    model = fresh_model(threshold=0)
    model.write(pm.DET_TAPS, 0xFF)
    model.write(pm.DET_BOX, 3)
    model.write(pm.MATCH_THRESHOLD, 0x8000)
    model.push_frame(frame)
    candidates = model.frame_log[0]["candidates"]
    assert len(candidates) > 64
    words = model.records()[0][2]
    assert words[0] >> 48 & 0xFF == 64
    assert words[1] & pm.STATUS_ION_OVERFLOW
    assert bool(words[1] & pm.STATUS_CAND_OVERFLOW) == model.frame_log[0]["cand_overflow"]
    assert model.counters()["CNT_ION_OVERFLOW"] == 1


def test_gate_forbids_pairing():
    tracker = pm.Tracker()
    config = pm.TrackConfig(mode=0, ion_count=1, width=64, height=16)
    gates = (10,) + (0xFFFF,) * 63
    params = pm.TrackParams(gates=gates)
    tracker.process(0, config, params, [pm.Ion(x=2560, y=2048)])
    result = tracker.process(1, config, params, [pm.Ion(x=2560 + 256, y=2048)])
    assert result.costs == [[pm.COST_FORBIDDEN]] and result.match == [None]
    assert result.words[5] >> 40 & 0xFF == pm.FLAG_COASTING
    wide = pm.TrackParams()
    open_tracker = pm.Tracker()
    open_tracker.process(0, config, wide, [pm.Ion(x=2560, y=2048)])
    assert open_tracker.process(1, config, wide, [pm.Ion(x=2816, y=2048)]).match == [0]


def test_sites_merge_by_x():
    tracker = pm.Tracker()
    config = pm.TrackConfig(mode=0, ion_count=4, width=128, height=16)
    params = pm.TrackParams()
    tracker.process(0, config, params, [pm.Ion(x=40 * 256, y=2048), pm.Ion(x=10 * 256, y=2048)])
    assert [t.x for t in tracker.tracks] == [2560, 10240]
    result = tracker.process(1, config, params, [pm.Ion(x=25 * 256, y=2048),
                                                 pm.Ion(x=10 * 256, y=2048),
                                                 pm.Ion(x=40 * 256, y=2048)])
    assert result.match == [0, 2]
    assert [ion.x for ion in result.ions] == [2560, 6400, 10240]
    assert [t.x for t in tracker.tracks] == [2560, 6400, 10240]
    sites = [(result.words[5 + 2 * n] >> 32 & 0x3F, result.words[5 + 2 * n] >> 40 & 0xFF)
             for n in range(4)]
    assert sites == [(0, 0x9), (1, 0xD), (2, 0x9), (3, pm.FLAG_EMPTY)]


def test_every_scene_runs():
    for name in frames.SCENES:
        raw_frames, _ = frames.make_scene(name, n_frames=3)
        height, width = raw_frames[0].shape
        model = fresh_model(width=width, height=height, ion_count=16)
        for raw in raw_frames:
            model.push_frame(raw)
        counts = model.counters()
        assert counts["CNT_RECORDS"] == 3
        print(f"{name}: {len(model.frame_log[-1]['candidates'])} candidates, "
              f"{len(model.frame_log[-1]['ions'])} ions, "
              f"{counts['CNT_FLAGGED_PIXELS']} flagged pixels")
        assert len(model.frame_log[-1]["ions"]) > 0
        if name == "saturated":
            assert counts["CNT_FLAGGED_PIXELS"] > 0


# Kuhn-Munkres

def km_objective(cost, skip_site, skip_ion, match):
    matched = [(i, j) for i, j in enumerate(match) if j is not None]
    return (sum(int(cost[i][j]) for i, j in matched) + skip_site * (len(cost) - len(matched))
            + skip_ion * ((len(cost[0]) if len(cost) else 0) - len(matched)))


def scipy_least_total(cost, skip_site, skip_ion, ions):
    """Least total(M) by linear_sum_assignment on the augmented problem.

    Sites may take a private dummy column at SKIP_SITE, ions a private dummy
    row at SKIP_ION, and dummies pair with each other at no cost."""
    from scipy.optimize import linear_sum_assignment

    sites = len(cost)
    big = 10 ** 9
    size = sites + ions
    square = np.zeros((size, size), dtype=np.int64)
    square[:sites, :ions] = big
    for i in range(sites):
        for j in range(ions):
            if cost[i][j] != pm.COST_FORBIDDEN:
                square[i, j] = cost[i][j]
    square[:sites, ions:] = big
    for i in range(sites):
        square[i, ions + i] = skip_site
    square[sites:, :ions] = big
    for j in range(ions):
        square[sites + j, j] = skip_ion
    rows, cols = linear_sum_assignment(square)
    return int(square[rows, cols].sum())


def test_km_assign_against_scipy():
    rng = np.random.default_rng(2101)
    cases = 0
    for sites in range(0, 9):
        for ions in range(0, 9):
            for _ in range(12):
                spread = int(rng.choice([4, 50, 600, 0xFFFE]))
                cost = rng.integers(0, spread + 1, (sites, ions))
                cost[rng.random((sites, ions)) < 0.25] = pm.COST_FORBIDDEN
                skip_site = int(rng.integers(0, 0x400))
                skip_ion = int(rng.integers(0, 0x400))
                match, total = pm.km_assign(cost.tolist(), skip_site, skip_ion, ions)
                used = [j for j in match if j is not None]
                assert len(used) == len(set(used)) and all(0 <= j < ions for j in used)
                assert all(cost[i][j] != pm.COST_FORBIDDEN for i, j in enumerate(match) if j is not None)
                if sites:
                    assert total == km_objective(cost.tolist(), skip_site, skip_ion, match)
                assert total == scipy_least_total(cost.tolist(), skip_site, skip_ion, ions), (sites, ions)
                cases += 1
    print(f"{cases} 2D assignments equal to linear_sum_assignment's total cost")


def test_km_assign_64_by_64():
    rng = np.random.default_rng(2102)
    cost = rng.integers(0, 0x2000, (64, 64))
    cost[rng.random((64, 64)) < 0.1] = pm.COST_FORBIDDEN
    match, total = pm.km_assign(cost.tolist(), 0x100, 0x100, 64)
    assert total == scipy_least_total(cost.tolist(), 0x100, 0x100, 64)


def test_tracker_2d_uses_kuhn_munkres():
    # Two tracks that cross: the linear program cannot follow them, the 2D solve can
    tracker = pm.Tracker()
    config = pm.TrackConfig(mode=1, ion_count=2, width=64, height=32)
    params = pm.TrackParams(alpha=0xFF, beta=0, skip_site=0x4000, skip_ion=0x4000)
    tracker.process(0, config, params, [pm.Ion(x=10 * 256, y=8 * 256), pm.Ion(x=20 * 256, y=24 * 256)])
    result = tracker.process(1, config, params, [pm.Ion(x=21 * 256, y=9 * 256),
                                                  pm.Ion(x=11 * 256, y=23 * 256)])
    assert result.match == [1, 0]
    assert result.total_cost == scipy_least_total(result.costs, 0x4000, 0x4000, 2)


# Permutation search

def brute_linear_orders(entries):
    """Distinct orders one adjacent swap, two adjacent swaps or one loss away."""
    count = len(entries)
    found = set()
    for a in range(count - 1):
        once = list(entries)
        once[a], once[a + 1] = once[a + 1], once[a]
        found.add(tuple(once))
        for b in range(count - 1):
            twice = list(once)
            twice[b], twice[b + 1] = twice[b + 1], twice[b]
            if b != a:
                found.add(tuple(twice))
    for a in range(count):
        lost = list(entries[:a]) + list(entries[a + 1:]) + [pm_perm.UNCONFIRMED]
        found.add(tuple(lost))
    return found


import perm_model as pm_perm  # noqa: E402


def test_linear_hypotheses_cover_the_reachable_orders():
    rng = np.random.default_rng(2201)
    for count in range(0, 9):
        for _ in range(10):
            entries = [(1, int(c)) for c in rng.integers(0, 4, count)]
            made = {tuple(h) for _, h in pm_perm.linear_orders(entries)}
            assert made == brute_linear_orders(entries), count


def test_search_declares_planted_swap():
    search = pm_perm.PermSearch()
    order = [0, 1, 0, 1]

    def beats(species_at_sites):
        out = []
        for site, species in enumerate(species_at_sites):
            scores = [0x1000] * 4
            scores[species] = 0x7000
            out.append(pm_perm.SiteBeat(site=site, origin=site, present=True, species=species,
                                        margin=0x6000, scores=tuple(scores)))
        return out

    events = []
    for frame_num in range(8):
        seen = order if frame_num < 5 else [0, 0, 1, 1]
        job = pm_perm.PermJob(frame_num=frame_num, mode=0, clear=frame_num == 0, sites=4)
        answer = search.frame(job, beats(seen))
        events += [(frame_num, kind, payload) for kind, payload in answer.events]
    acquired = [e for e in events if e[1] == pm_perm.EV_ORDER_ACQUIRED]
    reorders = [e for e in events if e[1] == pm_perm.EV_REORDER]
    assert [e[0] for e in acquired] == [2]
    assert reorders == [(6, pm_perm.EV_REORDER, pm_perm.reorder_payload(pm_perm.code_of(1, 1)))]
    assert search.entries == [(1, 0), (1, 0), (1, 1), (1, 1)]


def test_search_coasting_site_never_declared():
    # Site 1 is lost and site 2 coasts: the swap of sites 1 and 2 is never eligible
    search = pm_perm.PermSearch()
    species = [0, 1, 0, 1, 0]
    for frame_num in range(12):
        beats = []
        for site, kind in enumerate(species):
            present = not (frame_num >= 5 and site in (1, 2))
            scores = [0x0800] * 4
            scores[kind] = 0x7000
            beats.append(pm_perm.SiteBeat(site=site, origin=site, present=present,
                                          species=kind if present else 0,
                                          margin=0x6000 if present else 0,
                                          scores=tuple(scores) if present else (0, 0, 0, 0)))
        job = pm_perm.PermJob(frame_num=frame_num, mode=0, clear=frame_num == 0, sites=5)
        answer = search.frame(job, beats)
        assert not answer.declared
        assert all(kind != pm_perm.EV_REORDER for kind, _ in answer.events)


def test_order_report_series():
    order = [(1, 2), (0, 0), (1, 1), (1, 3), (1, 0), (1, 1), (1, 2)]
    payloads = pm_perm.report_payloads(order)
    assert len(payloads) == 2
    assert payloads[0] & 0x7 == 0b110 and payloads[0] >> 3 & 0x7 == 0
    assert payloads[1] & 0x7 == 0b110 and payloads[1] >> 18 & 0xF == 1 and payloads[1] >> 22 & 1
    assert not payloads[0] >> 22 & 1
    assert pm_perm.report_payloads([]) == [1 << 22]


def test_held_reorders():
    order = [(1, 0), (1, 1)]
    output = pm_perm.ReorderOutput()
    output.declare(5, 0x208000, order)
    output.merged()
    output.declare(6, 0x210000, order)
    output.declare(7, 0x218000, order)
    assert [event[3] for event in output.sent] == [5]
    output.series_done()
    reports = [(pm_perm.EV_ORDER_REPORT, 0, payload, 5) for payload in pm_perm.report_payloads(order)]
    assert output.sent[1:] == reports + [(pm_perm.EV_REORDER, 2, 0x218000, 7)]
    assert output.owed == (7, order)
    output.series_done()
    output.declare(8, 0x208000, order)
    output.merged()
    output.declare(9, 0x208000, order)
    output.series_done()
    assert output.sent[-1] == (pm_perm.EV_REORDER, 0, 0x208000, 9) and output.owed is None
    output.declare(10, 0x208000, order, double=True)
    for frame_num in range(11, 31):
        output.declare(frame_num, 0x208000, order)
    output.series_done()
    assert output.sent[-1] == (pm_perm.EV_REORDER, 15, 0x208000, 30) and output.owed == (30, order)


# Templates and species

def test_template_writes_go_to_the_inactive_set():
    model = pm.PxtModel()
    addr = pm.TMPL_BASE + 2 * pm.TMPL_SPECIES_STRIDE + 3 * pm.TMPL_ROW_STRIDE + 4 * 4
    assert not model.write(addr, 0xFFFE)
    assert model.read(addr) == (0xFFFFFFFE, False)
    model.write(pm.CTRL, pm.CTRL_COMMIT)
    assert model.read(pm.STATUS)[0] & 4
    assert model.templates[1, 2, 3, 4] == -2 and model.read(addr) == (0, False)


def test_template_write_refused_while_a_frame_uses_the_set():
    model = fresh_model()
    frame = flat_frame()
    beats = frames.frame_beats(frame)
    model.write(pm.CTRL, pm.CTRL_ENABLE | pm.CTRL_COMMIT)
    model.push_beats(beats[:100])
    # The commit waits for this frame, which uses the set the writes go to after it
    addr = pm.TMPL_BASE
    assert not model.write(addr, 5)
    model.push_beats(beats[100:])
    assert model.write(addr, 5) is False
    model.sets_in_flight = {model.tmpl_set ^ 1}
    assert model.write(addr, 6)
    assert model.counters()["CNT_TMPL_REFUSED"] == 1 and model.irq_status & pm.IRQ_TMPL_REFUSED


def test_species_chain_identified_and_acquired():
    raw_frames, truths = frames.make_scene("species", n_frames=5)
    model = fresh_model(width=128, height=32, ion_count=4, species=2)
    model.write(pm.ACQUIRE, 0x00030400)
    for raw in raw_frames:
        model.push_frame(raw)
    words = model.records()[-1][2]
    species = [words[5 + 2 * n] >> 38 & 3 for n in range(4)]
    confirmed = [words[5 + 2 * n] >> 56 & 3 for n in range(4)]
    assert species == truths[-1].notes["species"] == confirmed
    acquired = [pm.decode_event(e) for e in model.events() if e >> 60 == pm.EV_ORDER_ACQUIRED]
    assert acquired and acquired[0][3] == 2
    print(f"species {species}, order acquired in frame {acquired[0][3]}")


def test_swap_chain_reorder_declared():
    raw_frames, truths = frames.make_scene("swap")
    model = fresh_model(width=128, height=32, ion_count=5, species=2)
    model.write(pm.ACQUIRE, 0x00030400)
    model.write(pm.REORDER, 0x00020400)
    for raw in raw_frames:
        model.push_frame(raw)
    reorders = [pm.decode_event(e) for e in model.events() if e >> 60 == pm.EV_REORDER]
    print("reorders", reorders)
    assert len(reorders) == 1
    kind, a = reorders[0][2] >> 21 & 7, reorders[0][2] >> 15 & 63
    assert (kind, a) == (pm_perm.KIND_SWAP, 1)
    words = model.records()[-1][2]
    assert [words[5 + 2 * n] >> 56 & 3 for n in range(5)] == truths[-1].notes["species"]


def test_dark_beside_lost_never_a_reorder():
    raw_frames, _ = frames.make_scene("dark_lost")
    model = fresh_model(width=128, height=32, ion_count=5, species=2)
    model.write(pm.ACQUIRE, 0x00030400)
    model.write(pm.REORDER, 0x00020000)
    model.write(pm.TRACK_COAST, 3)
    for raw in raw_frames:
        model.push_frame(raw)
    kinds = [e >> 60 for e in model.events()]
    assert pm.EV_ION_LOST in kinds and pm.EV_REORDER not in kinds


# Ions seen on the ion stream

class SeenFrame:
    def __init__(self, ions, status):
        self.ions = ions
        self.status = status


def stream_frames(model):
    """The model's own ions of every frame, in the ion monitor's form."""
    seen = {}
    for entry in model.frame_log:
        beats = []
        for ion in entry["ions"]:
            beats.append({"x": ion.x, "y": ion.y, "species": ion.species, "best_score": ion.score,
                          "margin": ion.margin, "scores": list(ion.scores),
                          "flags": {"unfitted": int(ion.unfitted), "converged": int(ion.converged),
                                    "clipped": int(ion.clipped), "crowded": int(ion.crowded)},
                          "motion": {"vx": ion.motion_vx & 0x3FFF, "vy": ion.motion_vy & 0x3FFF,
                                     "estimated": ion.motion_flags >> 4 & 1,
                                     "converged": ion.motion_flags >> 3 & 1,
                                     "clipped": ion.motion_flags >> 2 & 1,
                                     "singular": ion.motion_flags >> 1 & 1,
                                     "saturated": ion.motion_flags & 1}})
        seen[entry["frame_num"]] = SeenFrame(beats, {"ion_overflow": 0})
    return seen


def replay(raw_frames, seen, **options):
    model = fresh_model(**options)
    model.ion_source = seen.get
    for raw in raw_frames:
        model.push_frame(raw)
    return model


def test_seen_ions_checked_against_the_float_models():
    raw_frames, _ = frames.make_scene("species", n_frames=3)
    options = dict(width=128, height=32, ion_count=4, species=2)
    own = fresh_model(**options)
    for raw in raw_frames:
        own.push_frame(raw)
    seen = stream_frames(own)

    # The model's own ions pass, and give the same records
    same = replay(raw_frames, seen, **options)
    assert same.records() == own.records() and not same.ion_mismatches
    assert len(same.position_deviations) == 12

    # A position 5/256 px off, a species swapped and a score 3 LSB off are each found
    seen[1].ions[2]["x"] += 5
    seen[2].ions[0]["species"] ^= 1
    seen[0].ions[3]["scores"][0] = (seen[0].ions[3]["scores"][0] + 3) & 0xFFFF
    wrong = replay(raw_frames, seen, **options)
    messages = [f"{frame}: {text}" for frame, text in wrong.ion_mismatches]
    print("\n".join(messages))
    assert any(text.startswith("1: ion 2") and "x " in text for text in messages)
    assert any(text.startswith("2: ion 0") and "species" in text for text in messages)
    assert any(text.startswith("0: ion 3") and "score of species 0" in text for text in messages)


def test_frame_without_seen_ions_is_an_error():
    raw_frames, _ = frames.make_scene("chain", n_frames=1, n_ions=4, width=64, height=16)
    model = replay(raw_frames, {})
    try:
        model.records()
    except AssertionError as error:
        assert "never left the fitter" in str(error)
    else:
        raise AssertionError("a frame without seen ions was not reported")


# Micromotion averages

PKG = os.path.join(HERE, "..", "..", "rtl", "common", "pxt_pkg.sv")
USABLE = pm.MOTION_ESTIMATED


def reference_average(values, rate):
    """Averages M of one axis after each estimate, by the recurrence written with floor division."""
    out = []
    average = 0
    for count, value in enumerate(values):
        # Weight 1 / 2^s with 2^s the smallest power of two above the count, at most 2^rate
        divisor = 1
        while divisor <= count and divisor < 2 ** rate:
            divisor *= 2
        average += (value * 128 - average) // divisor
        out.append(average)
    return out


def motion_ion(x, vx=0, vy=0, flags=USABLE, species=0):
    return pm.Ion(x=x * 256, y=8 * 256, species=species, unfitted=False,
                  motion_vx=vx, motion_vy=vy, motion_flags=flags)


def motion_params(rounds=1, enable=0x1, rate=1, limit=0x40):
    return pm.TrackParams(coast_limit=3, motion=pm.MotionParams(rounds=rounds, enable=enable,
                                                                 rate=(rate,) * 4, limit=(limit,) * 4))


def motion_fields(word):
    def s14(value):
        value &= 0x3FFF
        return value - 0x4000 if value & 0x2000 else value
    return (s14(word), s14(word >> 14), s14(word >> 28), s14(word >> 42), word >> 56 & 0x1F,
            word >> 61 & 1, word >> 62)


def test_motion_average_hand_worked():
    track = pm.Track(x=0, y=0)
    motion = pm.MotionParams(rounds=1, enable=1, rate=(2,) * 4, limit=(0x7FFF,) * 4)
    for value, average in ((100, 12800), (200, 19200), (200, 20800)):
        track.ion = motion_ion(0, vx=value, vy=-value)
        pm.motion_update(track, motion)
        assert track.average_x == average
    assert track.reported_average() == (162, -163)
    assert track.estimates == 3

    # Negative averages round toward minus infinity
    track = pm.Track(x=0, y=0)
    motion = pm.MotionParams(rounds=2, enable=1, rate=(1,) * 4, limit=(0x7FFF,) * 4)
    for value, average, reported in ((-3, -384, -3), (-1, -256, -2), (0, -128, -1), (0, -64, -1)):
        track.ion = motion_ion(0, vx=value)
        pm.motion_update(track, motion)
        assert (track.average_x, track.reported_average()[0]) == (average, reported)


def warm_up_params(rate, limit=0x7FFF):
    return pm.MotionParams(rounds=1, enable=1, rate=(rate,) * 4, limit=(limit,) * 4)


def take_estimate(track, motion, vx, vy, flags=USABLE):
    track.ion = motion_ion(0, vx=vx, vy=vy, flags=flags)
    return pm.motion_update(track, motion)


def test_motion_warm_up_shifts_by_hand():
    # k = 3 takes shifts 0, 1, 2, 2, 3, worked by hand on both axes
    track = pm.Track(x=0, y=0)
    motion = warm_up_params(3)
    series = ((64, -3), (192, 4), (0, -1), (320, 2), (96, -7))
    means = ((8192, -384), (16384, 64), (12288, 16), (19456, 76), (18560, -46))
    reported = ((64, -3), (128, 0), (96, 0), (152, 0), (145, -1))
    for (vx, vy), mean, average in zip(series, means, reported):
        track.ion = motion_ion(0, vx=vx, vy=vy)
        pm.motion_update(track, motion)
        assert (track.average_x, track.average_y) == mean
        assert track.reported_average() == average
    assert track.estimates == 5
    print("k = 3: shifts 0, 1, 2, 2, 3 give", [mean for mean, _ in means])


def test_motion_warm_up_count_saturates():
    # k = 7: the count stops at 255 and later estimates still move the average by 1/128
    track = pm.Track(x=0, y=0)
    motion = warm_up_params(7)
    for _ in range(256):
        track.ion = motion_ion(0, vx=100, vy=-100)
        pm.motion_update(track, motion)
    assert (track.average_x, track.average_y, track.estimates) == (12800, -12800, 255)
    track.ion = motion_ion(0, vx=612, vy=-612)
    pm.motion_update(track, motion)
    assert (track.average_x, track.average_y, track.estimates) == (13312, -13312, 255)
    assert track.reported_average() == (104, -104)


def test_motion_warm_up_rate_zero_replaces():
    # k = 0: every estimate replaces the average and the first one may raise the alarm
    track = pm.Track(x=0, y=0)
    motion = warm_up_params(0, limit=8)
    assert [take_estimate(track, motion, vx, 0) for vx in (10, -20, 7, 8)] == [True, False, None, True]
    assert (track.average_x, track.estimates) == (1024, 4)


def test_motion_warm_up_skips_spoiled_estimates():
    # A clipped estimate and a frame without an ion leave the count, so the next shift is still 1
    track = pm.Track(x=0, y=0)
    motion = warm_up_params(2)
    take_estimate(track, motion, 100, 0)
    take_estimate(track, motion, 500, 0, flags=pm.MOTION_ESTIMATED | pm.MOTION_CLIPPED)
    track.ion = None
    pm.motion_update(track, motion)
    assert (track.average_x, track.estimates) == (12800, 1)
    take_estimate(track, motion, 200, 0)
    assert (track.average_x, track.estimates) == (19200, 2)


def test_motion_warm_up_alarm_waits_for_the_count():
    # k = 2 and a sum above the limit from the first estimate: the rise waits for c = 4
    track = pm.Track(x=0, y=0)
    motion = warm_up_params(2, limit=64)
    rises = [take_estimate(track, motion, 100, 0) for _ in range(3)]
    assert rises == [None] * 3 and track.estimates == 3
    assert take_estimate(track, motion, 100, 0, flags=pm.MOTION_ESTIMATED | pm.MOTION_SATURATED) is None
    assert take_estimate(track, motion, 100, 0) is True
    assert track.estimates == 4 and track.alarm


@pytest.mark.parametrize("rate", range(8))
def test_motion_average_against_reference(rate):
    rng = np.random.default_rng(7100 + rate)
    values = [int(v) for v in rng.integers(-8192, 8192, 300)]
    track = pm.Track(x=0, y=0)
    motion = pm.MotionParams(rounds=1, enable=1, rate=(rate,) * 4, limit=(0x7FFF,) * 4)
    seen = []
    for value in values:
        track.ion = motion_ion(0, vx=value, vy=value // 3)
        pm.motion_update(track, motion)
        seen.append((track.average_x, track.average_y))
    assert [x for x, _ in seen] == reference_average(values, rate)
    assert [y for _, y in seen] == reference_average([v // 3 for v in values], rate)
    assert track.estimates == 255

    # The fixed point stays within the floor error of a float64 moving average
    ema = values[0] / 512
    for count, (value, (average, _)) in enumerate(zip(values[1:], seen[1:]), start=1):
        ema += (value / 512 - ema) / 2 ** min(rate, count.bit_length())
        assert abs(average / 65536 - ema) <= 2 ** rate * 2 ** -16 + 1e-12
    print(f"rate {rate}: 300 estimates bit exact, last average {seen[-1][0] / 65536:.5f} px^2")


def test_motion_average_check_can_fail():
    assert reference_average([100, 200], 2) != reference_average([100, 201], 2)
    assert reference_average([100, 200, 200], 2) == [12800, 19200, 20800]
    assert reference_average([-3, -1], 1) == [-384, -256]


@pytest.mark.parametrize("flags,taken", [
    (pm.MOTION_ESTIMATED, True),
    (pm.MOTION_ESTIMATED | pm.MOTION_CONVERGED, True),
    (pm.MOTION_ESTIMATED | pm.MOTION_CLIPPED, False),
    (pm.MOTION_ESTIMATED | pm.MOTION_SINGULAR, False),
    (pm.MOTION_ESTIMATED | pm.MOTION_SATURATED, False),
    (0, False),
])
def test_motion_flags_gate_the_average(flags, taken):
    track = pm.Track(x=0, y=0)
    motion = pm.MotionParams(rounds=1, enable=1)
    track.ion = motion_ion(0, vx=40, vy=-7, flags=flags)
    pm.motion_update(track, motion)
    assert (track.average_x, track.average_y, track.estimates) == ((40 * 128, -7 * 128, 1) if taken else (0, 0, 0))
    assert motion_fields(pm.motion_word(track, motion)) == (
        (40, -7) if taken else (0, 0)) + (40, -7, flags, 0, 0)


def test_motion_word_matches_the_package_layout():
    text = open(PKG).read()
    body = re.search(r"typedef struct packed \{([^{}]*)\}\s*pxt_motion_word_t;", text).group(1)
    widths = {"reserved": 2, "alarm": 1, "flags": 5, "frame_vy": 14, "frame_vx": 14,
              "avg_vy": 14, "avg_vx": 14}
    names = re.findall(r"(\w+);", body)
    assert names == list(widths)
    offsets = {}
    position = sum(widths.values())
    assert position == 64
    for name in names:
        position -= widths[name]
        offsets[name] = position
    assert offsets == {"avg_vx": 0, "avg_vy": 14, "frame_vx": 28, "frame_vy": 42, "flags": 56,
                       "alarm": 61, "reserved": 62}
    flags = re.search(r"typedef struct packed \{([^{}]*)\}\s*pxt_motion_flags_t;", text).group(1)
    assert re.findall(r"logic (\w+);", flags) == ["estimated", "converged", "clipped", "singular", "saturated"]

    track = pm.Track(x=0, y=0, average_x=-5 * 128, average_y=3 * 128 + 5, alarm=True)
    track.ion = motion_ion(0, vx=-8192, vy=8191, flags=pm.MOTION_ESTIMATED | pm.MOTION_SATURATED)
    word = pm.motion_word(track, pm.MotionParams(rounds=2, enable=1))
    assert word == ((-5 & 0x3FFF) << offsets["avg_vx"] | 3 << offsets["avg_vy"]
                    | 0x2000 << offsets["frame_vx"] | 0x1FFF << offsets["frame_vy"]
                    | 0x11 << offsets["flags"] | 1 << offsets["alarm"])


def test_alarm_rise_needs_the_count_and_falls_with_hysteresis():
    tracker = pm.Tracker()
    config = pm.TrackConfig(mode=0, ion_count=1, width=64, height=16)
    params = motion_params(rate=2, limit=0x100)
    events = []
    # 0.5 px^2 on each axis from the start: the sum 1.0 reaches 0x100 (0.5) at once, but needs 4 estimates
    for frame, value in enumerate([256] * 5 + [0] * 6):
        result = tracker.process(frame, config, params, [motion_ion(20, vx=value, vy=value)])
        events += [(frame, payload) for payload in result.motion_events]
    assert events[0] == (3, pm.ALARM_RISE)
    track = tracker.tracks[0]
    assert not track.alarm and len(events) == 2

    # Fall at the first frame with 4 * sum < 3 * limit, that is sum below 0x0C0
    averages = reference_average([256] * 5 + [0] * 6, 2)
    sums = [2 * (a >> 7) for a in averages]
    fall = next(k for k in range(5, 11) if 4 * sums[k] < 3 * 0x100)
    assert events[1] == (fall, 0)
    assert sums[fall - 1] >= 0xC0
    print(f"alarm rose in frame 3, fell in frame {fall} at sum {sums[fall]:#x}")


def test_alarm_limit_edges():
    # Exactly at the limit rises, and exactly at three quarters of it stays
    tracker = pm.Tracker()
    config = pm.TrackConfig(mode=0, ion_count=1, width=64, height=16)
    params = motion_params(rate=0, limit=0x100)
    first = tracker.process(0, config, params, [motion_ion(20, vx=0x80, vy=0x80)])
    assert first.motion_events == [pm.ALARM_RISE]
    held = tracker.process(1, config, params, [motion_ion(20, vx=0x60, vy=0x60)])
    assert held.motion_events == [] and tracker.tracks[0].alarm
    fell = tracker.process(2, config, params, [motion_ion(20, vx=0x60, vy=0x5F)])
    assert fell.motion_events == [0]
    below = tracker.process(3, config, params, [motion_ion(20, vx=0x80, vy=0x7F)])
    assert below.motion_events == [] and not tracker.tracks[0].alarm
    # Negative sums never rise against a limit of 0 unless they reach it
    params = motion_params(rate=0, limit=0)
    assert tracker.process(4, config, params, [motion_ion(20, vx=-1, vy=0)]).motion_events == []
    assert tracker.process(5, config, params, [motion_ion(20, vx=1, vy=-1)]).motion_events == [pm.ALARM_RISE]


def test_motion_follows_its_track():
    tracker = pm.Tracker()
    config = pm.TrackConfig(mode=0, ion_count=4, width=128, height=16)
    params = motion_params(rate=0, limit=0x100)
    ions = [motion_ion(30), motion_ion(50, vx=0x200, vy=0), motion_ion(70)]
    first = tracker.process(0, config, params, ions)
    assert first.motion_events == [1 | pm.ALARM_RISE]

    # A new ion on the left renumbers the moving track to site 2, and it keeps its average
    ions = [motion_ion(10), motion_ion(30), motion_ion(50, vx=0x40, vy=0), motion_ion(70)]
    second = tracker.process(1, config, params, ions)
    assert second.motion_events == [2]
    assert [t.average_x >> 7 for t in tracker.tracks] == [0, 0, 0x40, 0]
    words = second.words[4 + 2 * 4:]
    assert motion_fields(words[2])[:3] == (0x40, 0, 0x40)

    # Its average follows the track through a loss on the left; the event names the new index
    tracker.process(2, config, params, [motion_ion(30), motion_ion(50, vx=0x200), motion_ion(70)])
    for frame in range(3, 6):
        result = tracker.process(frame, config, params, [motion_ion(30), motion_ion(50, vx=0x10),
                                                         motion_ion(70)])
    assert result.lost_sites == [0]
    assert [t.x >> 8 for t in tracker.tracks] == [30, 50, 70]
    assert tracker.tracks[1].average_x >> 7 == 0x10


def test_motion_events_in_site_order_after_ion_lost():
    model = fresh_model(width=128, height=16, ion_count=4)
    ions = {}

    class Frame:
        def __init__(self, beats):
            self.ions = beats
            self.status = {}

    def beat(x, vx=0):
        return {"x": x * 256, "y": 8 * 256, "species": 0, "best_score": 0x7000, "margin": 0x7000,
                "flags": {"unfitted": 0, "converged": 1, "clipped": 0, "crowded": 0},
                "scores": [0x7000, 0x8000, 0x8000, 0x8000],
                "motion": {"vx": vx & 0x3FFF, "vy": 0, "estimated": 1, "converged": 1, "clipped": 0,
                           "singular": 0, "saturated": 0}}

    model.ion_source = ions.get
    assert not model.write(pm.MOTION_CTRL, 0x0101)
    assert not model.write(pm.MOTION_RATE, 0)
    assert not model.write(pm.TRACK_COAST, 0)
    scenes = [[beat(20), beat(40, 0x100), beat(60, 0x100)],
              [beat(40, 0), beat(60, 0)]]
    for frame, scene in enumerate(scenes):
        ions[frame] = Frame(scene)
        model.push_frame(flat_frame(width=128, height=16))
    kinds = [pm.decode_event(e)[:3] for e in model.events() if e >> 60 != pm.EV_FRAME_DONE]
    order = [k for k in kinds if k[0] in (pm.EV_ION_LOST, pm.EV_MOTION)]
    assert order == [(pm.EV_MOTION, 0, 1 | pm.ALARM_RISE), (pm.EV_MOTION, 0, 2 | pm.ALARM_RISE),
                     (pm.EV_ION_LOST, 0, 0), (pm.EV_MOTION, 0, 0), (pm.EV_MOTION, 0, 1)]
    records = model.records()
    assert [len(words) for _, _, words in records] == [18, 18]
    assert records[1][2][4 + 8 + 3] == 0


def test_motion_off_clears_without_an_event():
    tracker = pm.Tracker()
    config = pm.TrackConfig(mode=0, ion_count=2, width=64, height=16)
    params = motion_params(rate=0, limit=0x40)
    assert tracker.process(0, config, params, [motion_ion(20, vx=0x80)]).motion_events == [pm.ALARM_RISE]

    # Another species enabled: this track's estimator is off
    off = motion_params(rate=0, limit=0x40, enable=0x2)
    result = tracker.process(1, config, off, [motion_ion(20, vx=0x80)])
    assert result.motion_events == [] and result.words[4 + 4] == 0
    track = tracker.tracks[0]
    assert (track.average_x, track.estimates, track.alarm) == (0, 0, False)

    # Back on, the average starts again from the next estimate
    result = tracker.process(2, config, params, [motion_ion(20, vx=0x30)])
    assert result.motion_events == [] and tracker.tracks[0].average_x == 0x30 * 128
    assert tracker.process(3, config, motion_params(rounds=0), [motion_ion(20, vx=0x80)]).words[8] == 0


def test_clear_drops_the_alarm_without_an_event():
    tracker = pm.Tracker()
    params = motion_params(rate=0, limit=0x40)
    tracker.process(0, pm.TrackConfig(ion_count=2), params, [motion_ion(20, vx=0x80)])
    assert tracker.tracks[0].alarm
    result = tracker.process(1, pm.TrackConfig(ion_count=3), params, [motion_ion(20, flags=0)])
    assert result.status & pm.STATUS_TRACKS_CLEARED
    assert result.motion_events == [] and not tracker.tracks[0].alarm
    assert motion_fields(result.words[4 + 6]) == (0, 0, 0, 0, 0, 0, 0)
    assert len(result.words) == 6 + 3 * 3


def motion_model(raw_frames, seen=None, **options):
    model = fresh_model(**options)
    base = int(round((1.2 ** 2 + 1 / 12) * 4096))
    for addr, value in ((pm.MOTION_CTRL, 0x0102), (pm.MOTION_RATE, 0x1111),
                        (pm.MOTION_BASE_BASE, base), (pm.MOTION_LIMIT_BASE, 0x0080),
                        (pm.SH_PSF, 0x18181813), (pm.CTRL, pm.CTRL_ENABLE | pm.CTRL_COMMIT)):
        assert not model.write(addr, value)
    if seen is not None:
        model.ion_source = seen.get
    for raw in raw_frames:
        model.push_frame(raw)
    return model


def test_seen_motion_checked_against_the_width_rounds():
    raw_frames, truths = frames.micromotion_chain(species=(0, 0, 0, 0), moving=(1,), amplitude=1.2,
                                                  direction=0.0, n_frames=4, width=96, height=24)
    options = dict(width=96, height=24, ion_count=4)
    own = motion_model(raw_frames, **options)
    seen = stream_frames(own)

    # The model's own estimates pass, and the moving ion raises its alarm
    same = motion_model(raw_frames, seen, **options)
    assert same.records() == own.records() and not same.ion_mismatches
    assert len(same.motion_deviations) == 16
    moving = [pm.decode_event(e)[2] for e in own.events() if e >> 60 == pm.EV_MOTION]
    assert moving == [1 | pm.ALARM_RISE], moving
    vx = [ion.motion_vx / 512 for ion in own.frame_log[-1]["ions"]]
    print("vx of the last frame", [f"{v:.3f}" for v in vx], "truth", truths[-1].notes["motion"])
    # A Gaussian fitted to a smeared image reads more than a^2 / 2 (0.72 px^2 here)
    assert 0.72 <= vx[1] <= 1.1 and all(abs(v) < 0.15 for k, v in enumerate(vx) if k != 1)

    # vx 9 LSB off, a flag cleared and an estimate where none was made are each found
    seen[1].ions[1]["motion"]["vx"] = (seen[1].ions[1]["motion"]["vx"] + 9) & 0x3FFF
    seen[2].ions[0]["motion"]["saturated"] ^= 1
    seen[3].ions[2]["motion"]["estimated"] = 0
    wrong = motion_model(raw_frames, seen, **options)
    messages = [f"{frame}: {text}" for frame, text in wrong.ion_mismatches]
    print("\n".join(messages))
    assert any(text.startswith("1: ion 1: vx") for text in messages)
    assert any(text.startswith("2: ion 0: motion saturated") for text in messages)
    assert any(text.startswith("3: ion 2: motion estimated 0") for text in messages)


def tied_frame():
    """One moving ion half a pixel between rows 7 and 8, with a faint stripe on row 3.

    The stripe lies in the window of the upper placement only, so the two
    placements score within the tie tolerance but their width rounds differ."""
    truth = frames.Truth(x=np.array([24.0]), y=np.array([7.475]), photons=np.array([4000.0]), sigma=1.2,
                         background=10.0, motion=np.array([1.3]), direction=np.array([1.2]))
    expected = frames.expected_photons(truth, 16, 48)
    expected[3, 21:28] += 20.0
    noise = np.random.default_rng(1).normal(0.0, 1.0, expected.shape) * np.sqrt(expected)
    return np.rint(frames.CAMERA_OFFSET + expected + noise).astype(np.uint16)


def tied_model(raw, seen=None):
    model = fresh_model(width=48, height=16, ion_count=1)
    base = int(round((1.2 ** 2 + 1 / 12) * 4096))
    for addr, value in ((pm.SH_MODE, 0x03010100), (pm.MOTION_CTRL, 0x0102), (pm.MOTION_RATE, 0x1111),
                        (pm.MOTION_BASE_BASE, base), (pm.MOTION_LIMIT_BASE, 0x0080),
                        (pm.SH_PSF, 0x18181813), (pm.CTRL, pm.CTRL_ENABLE | pm.CTRL_COMMIT)):
        assert not model.write(addr, value)
    if seen is not None:
        model.ion_source = seen.get
    model.push_frame(raw)
    return model


def test_motion_judged_on_the_tied_placement():
    raw = tied_frame()
    own = tied_model(raw)
    seen = stream_frames(own)
    entry = own.frame_log[0]
    context, codes, candidates = own.context, entry["codes"], entry["candidates"]
    fitted, _, results = pm.fit_candidates(context, codes, candidates)
    index = fitted[0].candidate
    cand = results[index]

    # Fit the other placement and check that the case is a tie of the kind wanted
    choices = pm._choices(context, codes, candidates, results, index)
    mine = (cand.best_species, *cand.species[cand.best_species].best.offset)
    other = [choice for choice in choices if choice != mine]
    assert len(choices) == 2 and len(other) == 1, choices
    fit = pm._fit(context, [pm._chosen_ion(context, codes, cand, index, other[0])])[0]
    mine_fit = fitted[0].fit
    print("own", mine, f"{mine_fit.motion.vx:.4f} {mine_fit.motion.vy:.4f}",
          "other", other[0], f"{fit.motion.vx:.4f} {fit.motion.vy:.4f}")
    assert max(abs(fit.x - mine_fit.x), abs(fit.y - mine_fit.y)) <= pm.POSITION_TOLERANCE / 2
    assert max(abs(fit.motion.vx - mine_fit.motion.vx), abs(fit.motion.vy - mine_fit.motion.vy)) \
        > 2 * pm.MOTION_TOLERANCE

    # The model's own ion passes without a note
    same = tied_model(raw, seen)
    assert not same.ion_mismatches and not same.ion_notes

    # The other placement's ion passes with a note, and the record carries its estimate
    ion = seen[0].ions[0]
    ion.update(x=fit.x_q8, y=fit.y_q8)
    ion["flags"].update(converged=int(fit.converged), clipped=int(fit.clipped), crowded=int(fit.crowded))
    motion = fit.motion
    ion["motion"].update(vx=motion.vx_code & 0x3FFF, vy=motion.vy_code & 0x3FFF,
                         estimated=int(motion.estimated), converged=int(motion.converged),
                         clipped=int(motion.clipped), singular=int(motion.singular),
                         saturated=int(motion.saturated))
    taken = tied_model(raw, seen)
    print(taken.ion_mismatches, taken.ion_notes)
    assert not taken.ion_mismatches
    assert [frame for frame, _ in taken.ion_notes] == [0]
    assert f"tied placement at offset {other[0][1:]}" in taken.ion_notes[0][1]
    fields = motion_fields(taken.records()[0][2][-3])
    assert fields[:4] == (motion.vx_code, motion.vy_code, motion.vx_code, motion.vy_code), fields

    # An estimate that matches neither placement is reported against the model's own
    step = 1 if motion.vx >= mine_fit.motion.vx else -1
    ion["motion"]["vx"] = (motion.vx_code + step * 24) & 0x3FFF
    wrong = tied_model(raw, seen)
    print(wrong.ion_mismatches)
    assert not wrong.ion_notes
    assert [text for _, text in wrong.ion_mismatches if text.startswith("ion 0: vx")]
    assert f"model {mine_fit.motion.vx:.4f}" in wrong.ion_mismatches[0][1]
